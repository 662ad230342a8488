=========================
Glencoe-TF interface
=========================

Glencoe-TF receives one event in every 72-cycle slot on 24 stub links, finds track
seeds in pairs of barrel layers, extends them into the other layers, fits them with
a Kalman filter and sends the fitted tracks on a 128-bit AXI4-Stream. The first
word of every event leaves exactly 1,024 cycles after the first stub cycle of that
event. This document states what is seen at the ports and registers. Every rule is
given in closed form, so a reference model can compute the outputs of an event
from its inputs, the constants and the state carried between events.

Names of records and fields are those of the shared package (``gct_pkg``).
Integers are two's complement. ``x >>> k`` is an arithmetic shift right, which
rounds towards minus infinity. ``sat(x, W)`` clamps ``x`` to the signed range of
``W`` bits, and ``|x|`` is the magnitude as an unsigned number.

Ports
=====

The block has one clock and one active-low reset. All ports are synchronous to
``clk_i``.

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Direction
     - Description
   * - ``clk_i``
     - 1
     - in
     - Block clock, 450 MHz
   * - ``rst_ni``
     - 1
     - in
     - Asynchronous reset, active low, released through a two-stage synchronizer
   * - ``link_stub_i[l]``
     - 64
     - in
     - Stub word of link ``l`` (``stub_word_t``), 24 links
   * - ``link_stub_valid_i[l]``
     - 1
     - in
     - Stub word valid
   * - ``link_frame_i[l]``
     - 32
     - in
     - Framing word of link ``l``
   * - ``link_frame_valid_i[l]``
     - 1
     - in
     - Framing word valid
   * - ``link_frame_kind_i[l]``
     - 1
     - in
     - 0 for a header, 1 for a CRC trailer
   * - ``trk_tvalid_o``, ``trk_tready_i``
     - 1
     - out, in
     - Track stream handshake
   * - ``trk_tdata_o``
     - 128
     - out
     - Header or track word
   * - ``trk_tlast_o``
     - 1
     - out
     - Last word of an event
   * - ``ro_tvalid_o``, ``ro_tready_i``
     - 1
     - out, in
     - Readout stream handshake
   * - ``ro_tdata_o``
     - 64
     - out
     - Readout record word
   * - ``ro_tlast_o``
     - 1
     - out
     - Last word of a record
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - 1
     - in
     - APB4 control
   * - ``paddr_i``
     - 16
     - in
     - APB byte address, word aligned
   * - ``pwdata_i``, ``prdata_o``
     - 32
     - in, out
     - APB data
   * - ``pstrb_i``
     - 4
     - in
     - Ignored, every write is a full word
   * - ``pprot_i``
     - 3
     - in
     - Ignored
   * - ``pready_o``, ``pslverr_o``
     - 1
     - out
     - APB response
   * - ``irq_o``
     - 1
     - out
     - Level interrupt, the OR of the enabled interrupt status bits

The top level has one parameter, ``Build``. The prompt build (``BUILD_PROMPT``)
instantiates seed types 0 to 7 in every region (``NumSeedTypes = 8``) and fits
four helix parameters. The displaced build (``BUILD_DISPLACED``) adds the triplet
seed types 8 to 10 (``NumSeedTypes = 11``) and fits a fifth parameter, the
transverse impact parameter ``d0``. Rules that hold for the displaced build alone are marked as such where
they are given.

Spy capture belongs to both builds.

Reset
=====

The block has one clock domain and one reset. While ``rst_ni`` is low, and for
two cycles after it rises, the block is in reset. In reset ``pready_o``,
``trk_tvalid_o``, ``ro_tvalid_o`` and ``irq_o`` are low and the link inputs are
ignored, so no port accepts a transfer. An APB access that starts while the
block is in reset waits with ``pready_o`` low and completes normally once reset
ends.

Reset clears the run bit, the alignment, every counter, the output buffer, the
readout FIFO, the spy buffer and its event count, the arbiter state, the pending
swap and the interrupt status. Both banks of every constant table return to their
default values (the default constant set, ``gct_const_pkg``), and bank 0 becomes
the active bank. Events in flight are lost without a trace.

Links
=====

Stub word
---------

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Format
   * - 63:56
     - ``module_id``
     - Unsigned, carried to no output
   * - 55:53
     - ``layer``
     - 0 to 5 for L1 to L6. Values 6 and 7 select no memory
   * - 52:41
     - ``r``
     - Unsigned radius, LSB 0.5 mm
   * - 40:24
     - ``phi``
     - Unsigned azimuth, LSB 2π/2\ :sup:`17` (one phi unit)
   * - 23:9
     - ``z``
     - Signed, LSB 0.125 mm
   * - 8:4
     - ``bend``
     - Signed, stored and carried to no output
   * - 3:0
     - ``spare``
     - Ignored

Framing and CRC
---------------

A frame on one link is a header framing word, up to 72 stub words and a trailer
framing word. The header carries the event tag in bits 11:0. Bits 31:12 are
ignored. The trailer carries the CRC-32 of the frame. Framing words and stub words
have their own valid signals and may arrive in the same cycle. Idle cycles (no
valid) may appear anywhere.

The CRC uses the polynomial 0x04C11DB7, an initial value of 0xFFFFFFFF, no bit
reflection and no final inversion. It covers the header word (32 bits) and then
every stub word (64 bits) in arrival order, each most significant bit first. The
CRC takes the header of cycle 0 only, and starts from the initial value alone
when cycle 0 has none. A stub word in the cycle of the trailer is part of the
frame and of the CRC. Only the first trailer of a frame is compared, and words
after it are not folded in.

Alignment and slots
-------------------

After reset the block waits for the run bit. While running and not aligned, it
looks at every cycle for a majority: at least ``ALIGN_CFG.threshold`` enabled
links presenting a header with the same tag in that cycle. Only headers that
arrive after the cycle in which the write setting the run bit completes count.
A threshold of 0 behaves as 1. The first such cycle is
cycle 0 of slot 0 of event 0, and from then on a slot starts every 72 cycles.

In cycle 0 of every slot the event tag is the tag of the lowest-numbered enabled
link whose header tag is shared by at least ``threshold`` enabled links. If there
is none, the slot is empty. An empty slot starts no event, produces no output and
no readout record, and every link's words in it are discarded. The event number
counts slots, valid or empty, from 0 at alignment and wraps at 256. The sticky
alignment-lost status is set in cycle 4 of the ``ALIGN_CFG.loss``-th consecutive
empty slot (the first when ``loss`` is 0), and again at every further empty slot
of the run. Slot timing continues unchanged. Clearing the run bit stops new
events from starting and clears the alignment. Events in flight complete. Setting
the run bit again starts a new search for alignment once no event is in flight,
and the event number restarts from 0. For this rule an event is in flight through
its cycle 1013, which is later than the constants release that frees its bank, so
the search takes headers from cycle 1014 of the last event in flight on. The
windows of the events still in flight follow the slot timing of the old alignment,
and a new alignment before their last window would move the windows of new events
onto theirs.

Link checks
-----------

Each enabled link is checked for every event. A link fails the event when any of
the following holds. The three causes are counted separately, and a link can fail
with several causes at once.

.. list-table::
   :header-rows: 1

   * - Cause
     - Condition
   * - Header
     - No header in cycle 0, or a header whose tag is not the event tag
   * - CRC
     - A trailer whose CRC differs from the CRC computed over the frame
   * - Frame
     - No trailer by cycle 71, a header after cycle 0, a second trailer, or a stub word after the trailer

A stub word in a cycle before the header cannot occur, because the header arrives
in cycle 0. A failed link loses all its stubs of that event and sets its bit in
the event's link error mask. The other links of the event are not affected, and
every link starts afresh at the next cycle 0. A disabled link is ignored, is never
failed and contributes no stubs. Every stub of a passed link is accepted. Its
origin is its link number and its arrival cycle (0 to 71).

Schedule
========

Each processing step works on one event in a window of 72 cycles. The window
starts of an event are fixed offsets from its cycle 0.

.. list-table::
   :header-rows: 1

   * - Step
     - Window start (cycles)
     - Slot
   * - Link unpacker
     - 4
     - 0
   * - Stub router
     - 88
     - 1
   * - Seeding engines
     - 176
     - 2
   * - Projection and match
     - 264
     - 3
   * - Admission
     - 360
     - 5
   * - Kalman fitter (144 cycles)
     - 448
     - 6 and 7
   * - Duplicate removal
     - 632
     - 8
   * - Output formatter
     - 720
     - 10
   * - Constants release
     - 800
     - 11
   * - Emission strobe
     - 1016
     - 14

The header word of the event is presented on the track stream 8 cycles after the
emission strobe, which is cycle 1024. A step never waits for data, so the latency
does not depend on any event's content. An event uses the constants bank carried
in its descriptor from its cycle 0 until the constants release.

Routing
=======

The router takes the accepted stubs of an event in (arrival cycle, link) order.
Each stub selects its destination memories from its fields and the constants of
the event's bank.

* The home region is ``k = phi[16:14]`` and the local azimuth is
  ``u = phi[13:0]``. The home copy is primary and is stored with ``phi = u``.
* If ``u < edge_band``, a secondary copy goes to region ``k - 1`` (modulo 8),
  stored with ``phi = u + 16384``.
* If ``u >= 16384 - edge_band``, a secondary copy goes to region ``k + 1``
  (modulo 8), stored with ``phi = u - 16384``.
* L3 to L6 use one memory per region. L1 and L2 have a minus and a plus
  half. The minus half is selected when ``z < z_band`` and the plus half when
  ``z >= -z_band``, so both are selected in the band around z = 0.
* Layers 6 and 7 select no memory. Such stubs are counted as unrouted.

A copy therefore goes to one of the 64 memories (region ``k``, index from
``mem_of_layer``), up to four copies per stub. Within a region, index 0 is L1
minus, 1 L1 plus, 2 L2 minus, 3 L2 plus and 4 to 7 L3 to L6. Each copy is stored
as a ``stub_t`` with the stub's ``z``, ``r``, ``bend`` and origin.

A secondary copy with ``phi < 0`` lies in the lower edge band of its region and
is a copy of a stub of region ``k - 1``. A secondary copy with ``phi >= 16384``
lies in the upper edge band and is a copy of a stub of region ``k + 1``. The copies
of one memory therefore fall into three classes: primary, lower band and upper
band.

Within one memory, the copies of one arrival cycle are ranked by class in the order
primary, lower band, upper band, and within a class by link number. The primary
copies take the four write ports first. Of the ``f = 4 - min(p, 4)`` ports that the
``p`` primary copies of the cycle leave, the lower band takes at most
``ceil(f / 2)`` and the upper band at most ``floor(f / 2)``. A copy beyond the
ports of its class is refused and counted as port truncation. Any other copy is
stored when fewer than 32 copies are stored in the event and, for a band copy,
fewer than 4 copies of its band. Otherwise it is refused and counted as budget
truncation. The stored copies of a cycle are written at the next free addresses
in rank order. In closed form, a memory takes its copies in (arrival cycle, class,
link) order, and every copy is either stored or counted once.

The ports of a band depend on the primary copies and on that band alone, and so
do its places while the memory holds at most 24 primary copies. A flood of one
neighbour's edge band therefore truncates none of a memory's own stubs and none of
the copies of its other band while the memory holds at most 24 primary copies.

Stub memories
=============

Each memory has four pages of 32 entries, and event ``n`` uses page ``n mod 4``.
Address ``a`` lives in bank ``a mod 4``, row ``a div 4``. The memory keeps the
number of valid entries of each page. There are two copies, one streamed to the
seeding engines and one to the match engines. A stream delivers one row (four
entries) per cycle with the page count. The seeding stream delivers rows 0 to 7
once, starting 2 cycles after the seeding window start. The match stream delivers
rows 0, 1, ..., 7, 0, 1, ... for 72 cycles, starting 2 cycles after the match
window start, so the stream of the next event follows without a gap. Entries at or beyond the count are not valid.

Seeding
=======

There is one seeding engine per region and seed type. Seed type ``s`` pairs an
inner and an outer memory of the region and projects into the other four layers
(layer table in ``SeedLayers``). The displaced build adds the three triplet types
below, which also confirm each pair in a third memory and project into the
remaining three layers. It therefore has 88 seeding engines.

.. list-table::
   :header-rows: 1

   * - Type
     - Inner memory
     - Outer memory
     - Projection layers
   * - 0
     - L1 minus
     - L2 minus
     - L3, L4, L5, L6
   * - 1
     - L1 plus
     - L2 plus
     - L3, L4, L5, L6
   * - 2
     - L2 minus
     - L3
     - L1, L4, L5, L6
   * - 3
     - L2 plus
     - L3
     - L1, L4, L5, L6
   * - 4
     - L3
     - L4
     - L1, L2, L5, L6
   * - 5
     - L4
     - L5
     - L1, L2, L3, L6
   * - 6
     - L5
     - L6
     - L1, L2, L3, L4
   * - 7
     - L4
     - L6
     - L1, L2, L3, L5

.. list-table:: Triplet types (displaced build only)
   :header-rows: 1

   * - Type
     - Inner memory
     - Outer memory
     - Third memory
     - Projection layers
   * - 8
     - L3
     - L4
     - L5
     - L1, L2, L6
   * - 9
     - L4
     - L5
     - L6
     - L1, L2, L3
   * - 10
     - L3
     - L5
     - L6
     - L1, L2, L4

Pairs and the issue deadline
----------------------------

A seeding engine forms pairs from the primary copies and the upper-band copies of
its memories. The lower-band copies are match targets only. The region below forms
the same pair from its own stubs and its upper band where the pair's stub of this
region lies in this region's lower edge band. A pair whose stub of this region
lies beyond that band, which the constants allow where ``pair_dphi[s]`` exceeds
``edge_band``, is formed in neither region.

Inner stub ``i`` and outer stub ``j`` form a compatible pair when

* ``|phi_j - phi_i| <= pair_dphi[s]``, and
* ``|z_j - z_i| <= pair_dz[s]``.

The inner stubs are visited one per cycle in three groups, each in address order:

1. every primary inner copy, with the primary outer copies,
2. every upper-band inner copy, with the primary and upper-band outer copies,
3. every primary inner copy that is compatible with an upper-band outer copy, with
   the upper-band outer copies.

Visit ``v`` counts from 0 across the groups, so group 2 starts at the number of
primary inner copies and group 3 follows the last upper-band one. Visit ``v`` forms
the compatible pairs of its inner stub with the outer copies of its group. The
pairs are ordered by ``(v, j)``, and pair ``k`` has the issue cycle

* ``t_0 = v_0 + 1``
* ``t_k = max(v_k + 1, t_(k-1) + 1)``

and is issued when ``t_k <= 47``. The issued pairs are therefore a prefix of the
list. The others are counted as pair truncation.

Every pair of two primary copies comes before the pairs with an upper-band copy,
and its visit depends on the primary copies alone. The copies of the upper band
therefore change neither the issue cycles nor the seed buffer positions of the
pairs on a region's own stubs, and the copies of the lower band change no pair.

Tracklet arithmetic
-------------------

For an issued pair with inner stub ``a`` and outer stub ``b``:

.. code-block:: text

   dr    = b.r - a.r
   idx   = clamp(dr - gap_base[s], 0, 31)
   inv   = gap_recip[s][idx]                    unsigned, 18 bits
   rinv  = sat((-((b.phi - a.phi) * inv)) >>> 10, 18)
   tanl  = sat(((b.z - a.z) * inv) >>> 12, 18)
   phi0  = sat((a.phi << 2) + ((rinv * a.r) >>> 12), 18)
   z0    = sat((a.z << 3) - ((tanl * a.r) >>> 9), 18)

The units are: ``rinv`` in 2\ :sup:`-12` phi units per mm, ``phi0`` in quarter
phi units (region local), ``tanl`` in 2\ :sup:`-14`, ``z0`` in 1/64 mm. The
default ``gap_recip[s][i]`` is ``round(2^24 / (gap_base[s] + i))``.

A pair passes the cuts when ``|rinv| <= rinv_max[s]`` and ``|z0| <= z0_max[s]``.
Passing pairs enter the engine's seed buffer in issue order at indices 0 to 15.
Further passing pairs are counted as seed-buffer truncation. A seed holds its
helix parameters and the addresses of its inner and outer stubs. The canonical ID
of a seed is (region, seed type, index). In the displaced build a seed of a pair
type has ``d0 = 0`` and third stub address 0.

Triplets
--------

This subsection holds for the displaced build only.

A triplet engine loads the pages of its outer and third memories in the first
eight cycles of its window, into two register files of 32 entries. Its inner and
outer stubs form, order and issue pairs by the rules of the pair types above, with
``pair_dphi[s]``, ``pair_dz[s]`` and the issue deadline. Every issued pair gives
the pair helix ``rinv_p``, ``phi0_p``, ``tanl`` and ``z0`` of the tracklet
arithmetic, with no cut applied yet.

The pair is then confirmed in the third memory. With ``R = radius[L]`` of the
third layer, a stored stub ``c`` of that memory is in the window when
``|(c.phi << 2) - phi_w| <= trip_dphi[s]`` and ``|(c.z << 3) - z_w| <= trip_dz[s]``,
where

.. code-block:: text

   phi_w = sat(phi0_p - ((rinv_p * R) >>> 12), 18)
   z_w   = sat(z0 + ((tanl * R) >>> 9), 18)

A pair takes its third stub from the primary and upper-band copies of the third
memory. A pair of two primary copies takes a primary copy whenever its window holds
one, and otherwise an upper-band copy, which makes its triplet a late triplet. The
confirming stub is the one in the window with the smallest
``|(c.phi << 2) - phi_w|`` among the copies that the pair takes, ties going to the
lower address. A pair with no stub in
the window gives no seed, and a pair never gives more than one. With ``c`` the
confirming stub, the triplet helix is

.. code-block:: text

   e3    = sat((c.phi << 2) - sat(phi0_p - ((rinv_p * c.r) >>> 12), 18), 18)
   d0    = sat((-(e3 * d0_gain[s])) >>> 10, 18)
   rinv  = sat(rinv_p + ((d0 * rinv_corr[s]) >>> 12), 18)
   phi0  = sat(phi0_p + ((d0 * phi0_corr[s]) >>> 12), 18)

and ``tanl`` and ``z0`` are those of the pair. ``d0`` is signed with an LSB of
2\ :sup:`-7` mm. It is positive when the beam line lies to the left of the
direction of flight at the point of closest approach. The azimuth of the track at
radius ``r`` is then ``phi0 - asin(C r / 2) - d0 / r`` to first order in ``d0``,
where ``C`` is the signed curvature (exact form in the five-parameter fit).

The gains undo what the straight pair line in ``(r, phi)`` takes from ``d0``. For
the nominal radii ``r1``, ``r2`` and ``r3`` (mm) of the inner, outer and third
layers, the third stub lies ``-d0 (r3 - r1)(r3 - r2) / (r1 r2 r3)`` radians from
the pair line, and the line takes ``d0 (r1 + r2) / (r1 r2)`` from ``phi0`` and
``2 d0 / (r1 r2)`` from the curvature. The default gains are these factors in the
seed units:

* ``d0_gain[s] = round((π / 2) r1 r2 r3 / ((r3 - r1)(r3 - r2)))``
* ``rinv_corr[s] = round(2^35 / (2π r1 r2))``
* ``phi0_corr[s] = round(2^24 (r1 + r2) / (2π r1 r2))``

The three gains are unsigned. ``R`` is the ``radius`` entry of the third layer in
the event's bank, while ``e3`` takes the radius of the confirming stub itself.
Every sum and product above is exact before its shift and saturation, and ``-``
in the ``d0`` line negates the product before the shift.

A triplet passes the cuts when ``|rinv| <= rinv_max[s]``, ``|z0| <= z0_max[s]``
and ``|d0| <= d0_max[s]``, with the corrected ``rinv``. Passing triplets enter the seed buffer by the rules of the pair types, in the
issue order of their pairs. The first 4 passing late triplets follow all other
passing triplets, in the issue order of their pairs. A triplet of three primary
copies therefore keeps its seed buffer position whatever copies of the bands the
memories hold. A triplet seed holds its helix with ``d0`` and the addresses of its three stubs. The
pair truncation of a triplet type counts its pairs as for a pair type, and its
seed-buffer truncation counts every passing triplet that does not enter the buffer,
that is, the passing late triplets beyond the fourth and the other passing
triplets that find the buffer full, each once. A pair that finds no third stub, or
whose triplet fails a cut, is not counted.

Projection and match
====================

Grant sequence
--------------

Each region and seed type is a requester. Requester ``q = region * NumSeedTypes
+ s`` has ``e_q = min(n_q, match_quota[region][s], 16)`` eligible seeds, where
``n_q`` is the number of seeds in its buffer, and needs ``p_q = ceil(e_q / 4)``
passes. A pass carries the requester's next (up to) four eligible seeds in index
order. Weights are counted in passes, and an event uses the weights of its own
bank.

The 112 grants of an event are divided evenly between the regions. Grant ``g``
belongs to region ``g mod NumRegions``, so region ``r`` owns the
``G = 112 / NumRegions`` grants ``g = j * NumRegions + r`` (``j`` from 0 to
``G - 1``), which is 14 at eight regions. A grant that its region does not need
stays unused and no other region takes it. Each region keeps its own pointer
``ptr`` over its seed types and its own visit credit ``credit`` from event to
event. Both are 0 after reset. For each event and region the arbiter first limits
the carried credit to the weight of the seed type at the pointer, and then hands
out the region's grants in order of ``j``:

.. code-block:: text

   credit = min(credit, weight[ptr])
   j = 0
   while j < G and some p_(r, s) > 0:
     s = ptr
     if p_(r, s) == 0:
       credit = 0; ptr = (s + 1) mod NumSeedTypes; continue
     if credit == 0:
       credit = weight[s]
     grant j of region r to requester (r, s);  p_(r, s) -= 1;  credit -= 1;  j += 1
     if credit == 0 or p_(r, s) == 0:
       credit = 0; ptr = (s + 1) mod NumSeedTypes

Grant ``g`` of the event is issued in cycle ``g div 2`` of the match window to
match engine ``g mod 16``. The seeds of requester ``q`` that are not granted,
those above the quota included, are counted as match truncation. Every grant is
also counted for the seed type of its requester, in the grant counters.

The grants of a region therefore depend on that region's seed counts, weights,
quotas and carried state alone. A credit is carried only when a region ends an
event on its last grant. The ``min`` in the first line changes it only after a
bank swap has lowered the weight of the seed type at the pointer below that
credit. Because of it, no visit grants more passes than the weight of its seed
type, so in every event, the first one after a swap included, a requester with a
pending pass is granted within ``sum(weight)`` grants of its region, that is
within ``NumRegions * sum(weight)`` grants of the event start or of its own
previous grant, counted with the weights of that event. Every weight is at least
1, and the constants check keeps this round within the window, that is within 56
cycles.

Matching one seed
-----------------

For every projection layer ``L`` of the seed type, with ``R = radius[L]``:

.. code-block:: text

   phi_p = sat(phi0 - ((rinv * R) >>> 12), 18)
   z_p   = sat(z0 + ((tanl * R) >>> 9), 18)

In the displaced build the phi projection also takes the ``d0`` term,
``phi_p = sat(phi0 - ((rinv * R) >>> 12) - ((d0 * d0_proj[L]) >>> 16), 18)``.
The default ``d0_proj[L]`` is ``round(2^29 / (2π radius[L]))``, so the
subtracted term is ``d0 / R`` in quarter phi units. A seed of a pair
type has ``d0 = 0`` and projects as in the prompt build.

A projection into L1 or L2 uses the minus half when ``z_p < 0`` and the plus half
otherwise. A stored stub ``x`` of that memory is in the window when
``|(x.phi << 2) - phi_p| <= win_phi[s][L]`` and
``|(x.z << 3) - z_p| <= win_z[s][L]``. The matched stub of the layer is the one in
the window with the smallest ``|(x.phi << 2) - phi_p|``, ties going to the lower
address. The seed becomes a candidate when at least ``min_layers`` projection
layers are matched. The candidate holds its canonical ID, the seed's helix, the
hit mask and the stored stubs of its hit layers: the seed's own inner and outer
stubs (and third stub, for a triplet type) and the matched stubs. Layers without a
hit hold zero.

Candidates are written into the region's candidate buffer at position
``s * 16 + index``, so the buffer is in canonical order whatever the grant order.
The four positions of one pass form a row, and the row of grant ``g`` reaches the
buffer in cycle ``284 + g div 2`` of the event, so the rows of an event arrive in
cycles 284 to 339. A region's buffer writes one row per cycle into each of its
banks. The prompt build has one bank per region for both pages, and the displaced
build one bank per region and page. When both rows of a cycle belong to one bank,
the second waits in a queue. A region writes one waiting row per cycle, the rows
of the earlier event first, in a cycle in which the row's bank takes no new row.
A region's page holds ``P = 4 * NumSeedTypes`` rows (32, or 44 in the displaced
build), and at most ``P / 2`` of them wait at one time. Every row
of an event is therefore written by cycle ``339 + P / 2``, which is cycle 355 in
the prompt build and cycle 361 in the displaced build. In the prompt build the 16
cycles of a slot without rows (cycles 340 to 355) cover the wait before the next
event's rows arrive. In the displaced build a page has a bank of its own, so the
next event's rows never delay it.

Admission
=========

Admission works on each region alone and reads its candidates in canonical
order. Lane ``r`` of the fitter belongs to region ``r``. Its 12 thread slots are
split by seed type: type ``s`` owns slots ``base_s`` to
``base_s + fit_quota[r][s] - 1``, where ``base_s`` is the sum of the quotas of the
lower types. For each candidate:

1. A candidate none of whose stubs is a primary copy is a guest. It is dropped and
   counted.
2. Otherwise, if an admitted candidate of the region has the same hit mask and
   the same origin in every hit layer, the candidate is merged into it. It is
   dropped and counted.
3. Otherwise, if type ``s`` has admitted fewer than ``fit_quota[r][s]``
   candidates, the candidate is admitted into the next slot of type ``s``.
4. Otherwise it is counted as fit truncation of requester ``(r, s)``.

A guest holds the neighbour's stubs alone, which the neighbour holds as primary
copies, so a region sends no track without a stub of its own. The other boundary
duplicates are fitted in both regions and removed after the fit (section
"Duplicate removal").

Slots that receive no candidate are empty for the event.

Admission reads the buffer one row of four positions (the four seeds of one pass)
per cycle, so the 128 positions of a region are read in 32 cycles, row ``i`` of
every region in cycle ``361 + i`` of the event. In the displaced build a region has
176 positions, read in 44 cycles, row ``i`` in cycle ``362 + i``. The first read
follows the last cycle in which a row of the event can still be written (see
Projection and match), and the last read precedes cycle 408, in which the match
window two events later clears the page. The outcome is that of the rule above
applied one position at a time, including a merge into a candidate admitted earlier
in the same row.

Kalman fit
==========

Every admitted candidate is fitted by one thread, which starts from the seed's
helix and the initial covariance of its seed type and applies one update per hit
layer, from L1 to L6. The arithmetic is given in full in the section below. The
fit produces the fitted helix, the chi-square of each layer and their total.

Fit arithmetic
--------------

The state of a thread is the helix ``x = (rinv, phi0, tanl, z0)`` in the seed
units, indexed 0 to 3, each entry 18 bits signed. The covariance ``P`` is
symmetric and is held as the ten entries ``P[i][j]`` with ``i <= j``, each 24 bits
signed. ``P[i][j]`` for ``i > j`` means ``P[j][i]``. A covariance entry counts in
units of ``LSB_i * LSB_j / 4``, where ``LSB_i`` is the unit of state entry ``i``,
so a stored variance is four times the variance in state LSBs squared. The
measurement variances ``var_phi[L]`` and ``var_z[L]`` use the same convention
with the units of ``phi0`` and ``z0``. The tables ``var_phi``, ``var_z`` and
``cov_init`` are unsigned.

A thread of seed type ``s`` starts from the seed helix with
``P[k][k] = min(cov_init[s][k], 2^23 - 1)`` and every off-diagonal entry 0. It
then takes the layers L1 to L6 in order. A layer without a hit leaves ``x`` and
``P`` unchanged and has a chi-square of 0. A layer ``L`` with stored stub ``h``
applies the update below, in which every value is an exact integer and only
``sat`` and ``clamp`` bound a value. ``bitlen(v)`` is the number of bits of the
positive integer ``v``, ``shl(v, k)`` is ``v * 2^k`` for ``k >= 0`` and
``v >>> -k`` for ``k < 0``, and ``d[16:9]`` selects bits 16 to 9 of ``d``.

.. code-block:: text

    1  r       = h.r
       m1      = h.phi << 2
       m2      = h.z << 3

    2  a       = (rinv * r + 2^11) >>> 12
       b       = (tanl * r + 2^8) >>> 9
       q       = (a * a + 2^17) >>> 18
       h2      = (175797 * q + 2^15) >>> 16
       h1      = ((119696 + h2) * q + 2^15) >>> 16
       w       = ((107802 + h1) * q + 2^15) >>> 16
       p1      = sat(phi0 - a - ((a * w + 2^17) >>> 18), 18)
       p2      = sat(z0 + b + ((b * w + 2^17) >>> 18), 18)
       e1      = sat(m1 - p1, 18)
       e2      = sat(m2 - p2, 18)

    3  for i = 0 to 3:
         c1[i] = sat(P[i][1] - ((P[i][0] * r) >>> 12), 24)
         c2[i] = sat(P[i][3] + ((P[i][2] * r) >>> 9), 24)

    4  S11     = sat(c1[1] - ((c1[0] * r) >>> 12) + var_phi[L], 24)
       S12     = sat(c2[1] - ((c2[0] * r) >>> 12), 24)
       S22     = sat(c2[3] + ((c2[2] * r) >>> 9) + var_z[L], 24)

    5  det     = S11 * S22 - S12 * S12
       if det <= 0:
         chi2_layer[L] = 4095, x and P keep their values, the update ends here

    6  n       = bitlen(det)
       d       = shl(det, 18 - n)
       y0      = fit_recip[d[16:9]]
       t       = (d * y0) >>> 17
       u       = clamp(2^18 - t, 0, 2^18 - 1)
       y1      = min((y0 * u + 2^16) >>> 17, 2^18 - 1)

    7  for (a, A) in (11, S22), (12, -S12), (22, S11):
         if A == 0:
           g[a] = 0
           f[a] = 0
         else:
           f[a] = bitlen(|A|) - 17
           g[a] = sat((shl(A, -f[a]) * y1) >>> 17, 18)

    8  comb(v1, v2, a, b, o, T, W) =
         sat(sat(shl(v1 * g[a], f[a] - n + o), T) + sat(shl(v2 * g[b], f[b] - n + o), T), W)

    9  for j = 0 to 3:
         k1[j] = comb(c1[j], c2[j], 11, 12, 14, 20, 18)
         k2[j] = comb(c1[j], c2[j], 12, 22, 14, 20, 18)

   10  w1      = comb(e1, e2, 11, 12, 21, 26, 24)
       w2      = comb(e1, e2, 12, 22, 21, 26, 24)
       chi2_layer[L] = clamp((e1 * w1 + e2 * w2) >>> 14, 0, 4095)

   11  for j = 0 to 3:
         x[j]  = sat(x[j] + ((k1[j] * e1 + k2[j] * e2 + 2^12) >>> 13), 18)

   12  for i = 0 to 3, j = i to 3:
         P[i][j] = sat(P[i][j] - ((c1[i] * k1[j] + c2[i] * k2[j]) >>> 13), 24)

Step 6 gives ``1/det`` as ``y1 * 2^-(n + 16)``. The table entry approximates the
reciprocal of the mantissa ``d / 2^17``, and one Newton step refines it. Step 7
normalizes each entry of ``adj(S)`` to a mantissa of 17 significant bits, so
``g[a] * 2^(f[a] - n + 1)`` is the entry ``a`` of ``S^-1``. The gain
``K = P H^T S^-1`` is held in ``k1`` and ``k2`` with 13 fractional bits, and the
vector ``w = S^-1 (e1, e2)`` with 20 fractional bits. Step 12 uses the entries of
``P`` from before the update, and every ``c1``, ``c2``, ``k1``, ``k2`` comes from
the same update.

Steps 2 and 11 round to nearest. A truncating shift in either step would offset
the fitted helix by about half an LSB per update, and over six updates the offset
is a large part of the resolution of ``rinv`` and ``phi0``.

The fitted helix is ``x`` after the last layer. The track's chi-square is
``min(chi2_layer[0] + ... + chi2_layer[5], 65535)``.

.. list-table:: Fit results
   :header-rows: 1

   * - Result
     - Format
   * - ``par``
     - Fitted helix, 18 bits signed per entry, seed units
   * - ``chi2_layer[L]``
     - Unsigned, 12 bits, LSB 1/16, saturating
   * - ``chi2``
     - Unsigned, 16 bits, LSB 1/16, saturating sum of ``chi2_layer``

Step 2 predicts the stub on the circle through the beam line. With ``a`` in
radians (``a * 2π / 2^19``), the azimuth is ``phi0 - asin(a)`` and the path
length in the transverse plane is ``r * asin(a) / a``. Both use the series
``asin(a) / a = 1 + w / 2^18``, which is evaluated up to the term in ``a^6``.
The three constants are ``(π²/4)/6``, ``3(π²/4)²/40`` and ``5(π²/4)³/112`` in
units of 2\ :sup:`-18`, because ``q / 2^16`` is ``a²`` in units of ``π²/4``. The
prediction is within one LSB of ``phi0`` of the exact circle for
``|a| <= 0.31``, which is the turning angle at the pT cut in L6. Values of
``rinv`` outside the cut give a meaningless but bounded ``w``, and ``p1`` and
``p2`` saturate.

Steps 3 and 4 keep the slopes of the linear helix, which are the terms in ``r``,
and neglect the slope of ``z`` in ``rinv``. The exact slopes are larger
by at most 5 % at the pT cut in L6. The slopes set only the gain and the
chi-square, so the fitted helix still follows the exact prediction.

Five-parameter fit
------------------

This subsection holds for the displaced build only. The state has a fifth entry,
``x[4] = d0`` (18 bits signed, LSB 2\ :sup:`-7` mm), and the covariance holds the
15 entries ``P[i][j]`` with ``i <= j <= 4``, in the units of the four-parameter
fit. A thread starts from the seed's ``d0``, which is 0 for a pair type, with
``P[4][4] = min(cov_init[s][4], 2^23 - 1)``. Every candidate of the displaced
build is fitted this way, whatever its seed type.

In the displaced build a candidate reaches the fitter as ``cand5_t`` in the fit
input record ``fit5_wr_t``. Its helix ``helix5_t`` carries ``d0`` after ``z0``. The
fitted track is a ``fitted5_t``, which holds ``x[4]`` in ``par.d0``. The other
fields are those of ``cand_t``, ``fit_wr_t`` and ``fitted_t``. On the table write
bus, ``cov_init[s][4]`` is entry 4 of the ``cov_init`` row of seed type ``s``.

The fit follows the exact circle with impact parameter. With ``C`` the signed
curvature (``rinv``) and ``e = C d0``, the track crosses radius ``r`` at

.. code-block:: text

   phi(r) = phi0 - asin((r C / 2 (1 + d0^2 / r^2) + d0 / r) / (1 + e))
   z(r)   = z0 + tanl * (2 / C) asin((C / 2) sqrt((r^2 - d0^2) / (1 + e)))

and ``d0 = 0`` gives the helix of the prompt build. The update is that of the
four-parameter fit with the changes below. Steps not listed are unchanged, and
their loops over ``i`` and ``j`` run to 4.

Step 1 also forms ``g``, the slope of the azimuth in ``d0``. It takes ``1/r`` from
the same table and Newton step as step 6 takes ``1/det``.

.. code-block:: text

   1b  if r == 0:
         g     = 0
       else:
         nr    = bitlen(r)
         dr    = shl(r, 18 - nr)
         y0r   = fit_recip[dr[16:9]]
         tr    = (dr * y0r) >>> 17
         ur    = clamp(2^18 - tr, 0, 2^18 - 1)
         y1r   = min((y0r * ur + 2^16) >>> 17, 2^18 - 1)
         g     = min((y1r * 83443 + 2^(nr + 5)) >>> (nr + 6), 2^18 - 1)

Step 1b reads ``fit_recip`` in the bank of the thread, as step 6 does. ``g`` is
within 3 LSB of ``2^29 / (2π r)`` and is ``2^18 - 1`` for ``r`` below 326, so at a
layer radius it can differ from the default ``d0_proj[L]`` by 2 LSB.

Step 2 keeps its lines for ``a``, ``b``, ``q``, ``h2``, ``h1``, ``w``, ``e1`` and
``e2``, and its ``p1`` and ``p2`` are replaced by the lines below, which add the
terms in ``d0`` up to the second order in ``e`` and in ``d0 / r``. ``wA`` is ``w``
formed by the lines for ``q``, ``h2``, ``h1`` and ``w`` from ``A`` in place of ``a``.

.. code-block:: text

   2b  af      = (rinv * r + 2^7) >>> 8
       dl      = (d0 * g + 2^11) >>> 12
       v       = (dl * dl * 20213 + 2^36) >>> 37
       ep      = (af * dl * 20213 + 2^35) >>> 36
       ep2     = (ep * ep + 2^17) >>> 18
       A0      = sat(af + dl + ((af * v + 2^17) >>> 18), 22)
       A1      = sat(A0 - ((A0 * ep + 2^17) >>> 18) + ((A0 * ep2 + 2^17) >>> 18), 22)
       A       = sat((A1 + 2^3) >>> 4, 18)
       lam     = 2^18 - ((v + ep + 1) >>> 1)
       bL      = (b * lam + 2^17) >>> 18
       p1      = sat(phi0 - ((A1 + ((A1 * wA + 2^17) >>> 18) + 2^3) >>> 4), 18)
       p2      = sat(z0 + bL + ((bL * w + 2^17) >>> 18), 18)

``af`` and ``dl`` are ``r C / 2`` and ``d0 / r`` in 2\ :sup:`-4` quarter phi
units, ``v`` is ``(d0 / r)^2`` and ``ep`` is ``e``, both in units of
2\ :sup:`-18`. The sum in ``p1`` is rounded once, so the prediction of phi carries a
single rounding to quarter phi units rather than one for each term. With
``d0 = 0`` the prediction of ``z`` is that of the prompt build, and that of phi
differs from it only in rounding.

Over the configured ``d0`` range and up to the turning angle at the pT cut, the
prediction of phi is within one LSB of ``phi0`` of the exact circle. The prediction
of ``z`` keeps the arcsine term ``w`` of the prompt helix, which leaves it within
4 LSB of ``z0`` of the exact circle in L1 to L3 and within 32 LSB in L4 to L6, well
below the ``z`` resolution of those layers.

Steps 3 and 4 take the slope ``-g / 2^16`` of the azimuth in ``d0``:

.. code-block:: text

   3   for i = 0 to 4:
         c1[i] = sat(P[i][1] - ((P[i][0] * r) >>> 12) - ((P[i][4] * g) >>> 16), 24)
         c2[i] = sat(P[i][3] + ((P[i][2] * r) >>> 9), 24)

   4   S11     = sat(c1[1] - ((c1[0] * r) >>> 12) - ((c1[4] * g) >>> 16) + var_phi[L], 24)
       S12     = sat(c2[1] - ((c2[0] * r) >>> 12) - ((c2[4] * g) >>> 16), 24)
       S22     = sat(c2[3] + ((c2[2] * r) >>> 9) + var_z[L], 24)

The gain is held with 17 fractional bits instead of 13, which changes steps 9, 11
and 12:

.. code-block:: text

   9   for j = 0 to 4:
         k1[j] = comb(c1[j], c2[j], 11, 12, 18, 25, 23)
         k2[j] = comb(c1[j], c2[j], 12, 22, 18, 25, 23)

   11  for j = 0 to 4:
         x[j]  = sat(x[j] + ((k1[j] * e1 + k2[j] * e2 + 2^16) >>> 17), 18)

   12  for i = 0 to 4, j = i to 4:
         P[i][j] = sat(P[i][j] - ((c1[i] * k1[j] + c2[i] * k2[j]) >>> 17), 24)

A triplet seed comes from the outer layers, so the updates in L1 and L2 start from
a broad prior of ``rinv``, ``phi0`` and ``d0``. With 13 fractional bits, step 12 of
these updates subtracts two nearly equal terms and leaves too little precision in
the covariance, and the gain of ``rinv`` in the third update leaves the 18-bit
range.

The slopes neglect the arcsine and the factor ``1 + e`` in the terms in ``d0``, as
the four-parameter fit neglects the slope of ``z`` in ``rinv``. The fitted helix is
``x`` after the last layer with ``d0`` in ``x[4]``, and the chi-square of each layer
and the total are formed as in the four-parameter fit.

The five-parameter update keeps the thread schedule of the prompt build. An update
takes 24 stages, a lane holds 24 thread contexts and fits 12 candidates per event,
so the fit quotas and the capacities are those of the prompt build. Because ``g``
is formed before a thread enters the update, every fitted track of the displaced
build is written 9 cycles later than in the prompt build. The last track of an
event is written 178 cycles after the fit window starts, before duplicate removal
reads it.

Duplicate removal
=================

Two fitted tracks share a stub in layer ``L`` when both have a hit in ``L`` with
the same origin. Regions ``r`` and ``r + 1`` (modulo the number of regions) are
neighbours. Track ``A`` is removed when some other track ``B`` of the same event,
of the same region or a neighbouring one, shares at least two stubs with ``A`` and
is better. ``B`` is better when it has more hit layers, or as many and a smaller
total chi-square, or both equal and a smaller canonical ID. The canonical ID is
compared as the number ``{region, type, index}``. ``B`` counts whether or not it
is removed itself. The rule is applied to every pair, so the result does not
depend on any order. Removed tracks are counted per region of ``A``. The layer
count is compared first because the total chi-square grows with the number of
layers.

A track near a region edge can be found in both regions, in each from its own
stubs and the copies of the edge band. Both regions fit it, and the rule keeps one
fit when the two share at least two stubs. A track that one region alone finds is
sent by that region. A track of the neighbour's stubs alone is a guest, so a
flood of one region adds no such track to its neighbour.

Output
======

Ranking and caps
----------------

The surviving tracks are ranked by the key (``|rinv|``, canonical ID), ascending.
A track is dropped by its region's cap when at least ``region_cap[r]`` tracks of
the same region rank before it. Of the rest, a track is dropped as overflow when
at least 64 rank before it. The remaining tracks are sent in rank order. Quality
bits are ``{chi2 <= q_chi2_tight, chi2 <= q_chi2_loose, hits >= q_hits}``, where
``hits`` is the number of hit layers.

Words
-----

Every event with a valid slot sends a header word, followed by one word per
track. ``trk_tlast_o`` marks the last word, which is the header when there are no
tracks.

.. list-table:: Header word
   :header-rows: 1

   * - Bits
     - Field
   * - 127:116
     - Event tag
   * - 115:108
     - Event number
   * - 107:101
     - Track count, 0 to 64
   * - 100:77
     - Link error mask
   * - 76:71
     - Truncation flags, listed from the most significant bit down (router port in bit 76): router port, router budget, seeding (pair or seed buffer), match, fit, output (cap or overflow)
   * - 70:0
     - Zero

.. list-table:: Track word
   :header-rows: 1

   * - Bits
     - Field
   * - 127:110
     - ``rinv``
   * - 109:92
     - ``phi0``, region local
   * - 91:74
     - ``tanl``
   * - 73:56
     - ``z0``
   * - 55:40
     - Total chi-square, unsigned, LSB 1/16
   * - 39:34
     - Hit mask, bit ``L`` for layer ``L``
   * - 33:31
     - Quality bits: 33 tight chi-square, 32 loose chi-square, 31 hit count
   * - 30:20
     - Canonical ID (region 30:28, type 27:24, index 23:20)
   * - 19:2
     - ``d0``, LSB 2\ :sup:`-7` mm, zero in the prompt build
   * - 1:0
     - Zero

Emission and the drop rule
--------------------------

The output buffer has eight pages, and event ``n`` uses page ``n mod 8``. The
schedule needs six. A page is occupied from the formatter window start of its
event until its last word is accepted. If the page of event ``n`` is still
occupied at the formatter window start of event ``n``, event ``n`` is dropped
whole: it sends no word and is counted as a page drop. A page whose last word is
accepted in the cycle of that window start still counts as occupied. The report
of a dropped event has no track, cap or overflow counts. Its readout record has
the output truncation flag clear, and the region-cap and overflow counters do not
count it.

Events leave in event order. The header of event ``n`` is presented in cycle
1024 of the event or, if the previous event's last word has not been accepted by
then, in the cycle after it is. Each later word of the event is presented in the
cycle after the previous word is accepted. With ``trk_tready_i`` held high, every
header leaves exactly 1,024 cycles after the event's cycle 0. Backpressure delays
words but never alters, drops or reorders them.

Readout
=======

After the output formatter has finished an event, the monitor takes a readout
record of four 64-bit words in cycle 729 of the event and writes its four words
into the readout FIFO (64 words) in cycles 730 to 733, so it is complete from
cycle 734. A word counts against the 64 until the stream accepts it. If fewer than
four words are free in cycle 729, the record is dropped whole and counted. The
FIFO drains to the readout stream, which the DAQ may stall for any time. Nothing in
the readout path affects the track path.

.. list-table:: Readout record
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 63:60
     - Kind, 1 for an event record
   * - 0
     - 59:48
     - Event tag
   * - 0
     - 47:40
     - Event number
   * - 0
     - 39:16
     - Link error mask
   * - 0
     - 15:8
     - Tracks sent, 0 for an event dropped by the output page rule
   * - 0
     - 5:0
     - Truncation flags, in the order of the header (router port in bit 5)
   * - 1
     - 63:0
     - Router port, router budget, pair and seed-buffer truncation, 16 bits each, listed from the most significant bit down
   * - 2
     - 63:0
     - Match truncation, guests, merges and fit truncation, 16 bits each, listed from the most significant bit down
   * - 3
     - 63:0
     - Duplicates removed, region-cap drops, overflow (16 bits each), unrouted stubs (15 bits), page drop (bit 0)

Each count is the event's total, saturated at its width. ``ro_tlast_o`` marks
word 3.

Spy capture
-----------

Spy capture keeps the raw link words, the output words and the counts of
selected events in a spy buffer and sends them on the readout stream as spy
records. The buffer keeps one record at a time, and a record has at most 2,048
words.

An event is selected by the rules enabled in ``SPY_CTRL``:

.. list-table::
   :header-rows: 1

   * - Bit
     - Rule
     - The event is selected when
     - Known at
   * - 0
     - Tag
     - Its event tag equals ``SPY_TAG``
     - Cycle 0
   * - 1
     - Every Nth event
     - It is the Nth valid event since the last one selected by this rule or since the last write to ``SPY_EVERY``, with ``N = SPY_EVERY``. ``N = 0`` selects none
     - Cycle 0
   * - 2
     - Link error
     - Its link error mask is not zero
     - Cycle 88
   * - 3
     - Truncation
     - A truncation flag of its header word is set, or it is dropped by the output page rule
     - Cycle 720

The spy registers are sampled at cycle 0 of every valid event, so a write changes
only the events that start after it. Rules 0 to 2 select early and rule 3 selects
late. The count of rule 1 advances at every valid event whether or not bit 1 is
set, and it stops at 65,535. While bit 1 is clear no event is selected by the
rule, so the count is not restarted, and software writes ``SPY_EVERY`` when it
sets bit 1. An event after the 65,535th is never the Nth, so a count that has
stopped selects no event until the next write to ``SPY_EVERY``. A link counts as
enabled for a word when ``LINK_EN`` enables it in the cycle in which the word
arrives.

Capture follows these rules, with cycles counted from the event's cycle 0:

1. The buffer is busy from the cycle of the decision that keeps a record until the
   cycle in which the last word of that record is accepted. A record that ends in
   the cycle of a decision still counts as busy.
2. If the buffer is not busy at cycle 0, the event's raw words are taken. These are
   every valid stub word and framing word of every enabled link in cycles 0 to 71.
3. The early decision is taken at cycle 88. An event selected early is kept with
   its raw words when the buffer was not busy in any cycle from 0 to 88 and the
   record fits. Otherwise the selection is dropped whole and counted, as a size
   drop when only the fit failed and as a busy drop in every other case.
4. The late decision is taken at cycle 720. An event selected late and not kept
   early is kept without raw words when the buffer is not busy. Otherwise the
   selection is dropped whole and counted as a busy drop.

The outcome of a late decision is taken with the buffer state of cycle 720 but
becomes visible when the monitor writes the event's readout record, before the
next early decision. ``SPY_STATUS`` shows a late keep, and the counters and
``IRQ_STATUS`` show a late drop, from the cycles after it.

The early decisions fall in cycle 16 of a slot and the late ones in cycle 0, so
two decisions never meet in one cycle. An event that is not selected early leaves
the buffer free. An event whose early selection was dropped can still be kept
without raw words at its late decision, and its early drop stays counted. Note
that the raw words of event ``n + 1`` arrive before the early decision of event
``n``, so the buffer holds both until that decision.

A record fits when its raw words number at most 1,914, which leaves room for the
largest track section and the counts. A full event with correct framing takes
1,848 raw words.

A kept record contains, in this order:

1. The raw section, when raw words were taken. For every cycle from 0 to 71 in which
   an enabled link has a valid word, there is a map word, followed by that cycle's
   stub words in link order, unchanged, and then its framing words in link order.
   Words of disabled links are not taken, and their map bits are 0.
2. The track section, unless the event was dropped by the output page rule. This is
   the header word and every track word of the event, as the formatter writes them,
   each 128-bit word sent as two words (bits 127:64 first).
3. The four words of the event's readout record.

.. list-table:: Raw section words
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - Map
     - 63:57
     - Arrival cycle, 0 to 71
   * - Map
     - 47:24
     - Framing word valid, bit ``l`` for link ``l``
   * - Map
     - 23:0
     - Stub word valid, bit ``l`` for link ``l``
   * - Framing
     - 32
     - Kind, 0 for a header and 1 for a trailer
   * - Framing
     - 31:0
     - Framing word

Bits not listed are 0. The record is ready in the cycle in which the monitor writes
the event's readout record, or would write it if the FIFO were full. It is sent in
segments of at most 63 of its words, each led by a segment word and ended with
``ro_tlast_o``, so a segment is at most 64 words long. Every segment but the last
holds 63 words. A segment that holds words of the track section is not started
before the formatter has written the whole track section, which can be later than
the readout record.

.. list-table:: Segment word
   :header-rows: 1

   * - Bits
     - Field
   * - 63:60
     - Kind, 2 for a spy segment
   * - 59:48
     - Event tag
   * - 47:40
     - Event number
   * - 39:34
     - Segment number, from 0
   * - 33
     - Last segment of the record
   * - 32
     - Raw section present
   * - 31:28
     - Rules that selected the event: 31 truncation, 30 link error, 29 every Nth event, 28 tag. A bit is set for every rule enabled in ``SPY_CTRL`` at the event's cycle 0 whose condition holds, also when that rule's selection was dropped or came after the record was kept
   * - 27:21
     - Tracks sent, 0 to 64
   * - 20:9
     - Raw words in the record, map words included, 0 without a raw section
   * - 8
     - Track section present
   * - 7:0
     - Zero

The readout stream sends readout records and spy segments whole and never mixes
their words. Whenever the stream is between packets, a complete readout record in
the FIFO goes first, and otherwise the next segment of a ready spy record. A
packet is chosen in the cycle before its first word is presented. With
``ro_tready_i`` held high, a slot adds at most one readout record of four words and
a segment takes at most 64 cycles, so spy capture never fills the FIFO. Spy
capture reads copies of the link words and of the output words, and nothing in it
can stall or alter the track path.

Registers
=========

Every register is 32 bits. Bits outside the listed fields read 0 and are not
kept. Register and table accesses complete in the first cycle of the access
phase. Table reads are served from a copy that only APB uses, so they keep this
timing under any traffic. Every access from 0x0100 to 0x0FFF, mapped or not,
takes two wait states. A counter read returns the value that the counter holds in
the cycle before the access completes. An access to an unmapped address, a write to a read-only
register and a write to a constant bank in use complete with ``pslverr_o`` and
have no effect. Reads of unmapped addresses return 0. A read of
``COUNTER_CLEAR`` returns 0 without ``pslverr_o``.

.. list-table:: Control and status
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Description
   * - 0x0000
     - ``ID``
     - RO
     - 0x47435446
     - Block identifier
   * - 0x0004
     - ``BUILD``
     - RO
     - 0x00200800
     - Bit 0 displaced build, bits 15:8 seed types per region, bits 23:20 release major, bits 19:16 release minor
   * - 0x0008
     - ``CTRL``
     - RW
     - 0
     - Bit 0 run
   * - 0x000C
     - ``SWAP``
     - RW
     - 0
     - Writing 1 to bit 0 requests a swap. Reads return the pending bit
   * - 0x0010
     - ``STATUS``
     - RO
     - 0x00000008
     - Bit 0 aligned, bit 1 active bank, bit 2 swap pending, bit 3 shadow bank writable, bits 7:4 result of the last constants check
   * - 0x0014
     - ``LINK_EN``
     - RW
     - 0x00FFFFFF
     - Link enables, bit ``l`` for link ``l``. The checks and the stubs of a link follow its enable at the event's cycle 0, and spy capture follows the enable of each cycle
   * - 0x0018
     - ``ALIGN_CFG``
     - RW
     - 0x0000040D
     - Bits 4:0 threshold, bits 11:8 loss (empty slots before alignment-lost)
   * - 0x001C
     - ``IRQ_STATUS``
     - W1C
     - 0
     - Bit 0 alignment lost (sticky), bit 1 swap done, bit 2 swap refused, bit 3 readout record dropped, bit 4 spy selection dropped
   * - 0x0020
     - ``IRQ_ENABLE``
     - RW
     - 0
     - Enables for ``IRQ_STATUS``
   * - 0x0024
     - ``EVENT_COUNT``
     - RO
     - 0
     - Events started, wrapping

The displaced build reads 0x00300B01 from ``BUILD`` (release 3.0, 11 seed types,
bit 0 set).

.. list-table:: Spy capture
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Description
   * - 0x0030
     - ``SPY_CTRL``
     - RW
     - 0
     - Bit 0 select by tag, bit 1 every Nth event, bit 2 link error, bit 3 truncation
   * - 0x0034
     - ``SPY_TAG``
     - RW
     - 0
     - Bits 11:0 event tag to select
   * - 0x0038
     - ``SPY_EVERY``
     - RW
     - 0
     - Bits 15:0 ``N``. A write also restarts the count of valid events
   * - 0x003C
     - ``SPY_STATUS``
     - RO
     - 0
     - Bit 0 buffer busy, bits 15:8 event number of the record kept while busy, 0 while not busy

.. list-table:: Counters (read only, 16-bit saturating, zero-extended)
   :header-rows: 1

   * - Address
     - Counter
   * - 0x0100 + 16 l + 4 c
     - Link ``l`` failures by cause ``c`` (0 header, 1 CRC, 2 frame)
   * - 0x0400 + 4 m
     - Router port truncation of memory ``m`` (``m = 8 region + index``)
   * - 0x0500 + 4 m
     - Router budget truncation of memory ``m``
   * - 0x0600 + 64 r + 4 s
     - Pair truncation of region ``r``, seed type ``s``
   * - 0x0800 + 64 r + 4 s
     - Seed-buffer truncation
   * - 0x0A00 + 64 r + 4 s
     - Match truncation
   * - 0x0C00 + 64 r + 4 s
     - Fit truncation
   * - 0x0E00 + 4 r
     - Guests dropped in region ``r``
   * - 0x0E20 + 4 r
     - Merged candidates
   * - 0x0E40 + 4 r
     - Duplicates removed
   * - 0x0E60 + 4 r
     - Region-cap drops
   * - 0x0E80
     - Output overflow
   * - 0x0E84
     - Output page drops
   * - 0x0E88
     - Readout records dropped
   * - 0x0E8C
     - Unrouted stubs
   * - 0x0E90
     - Readout records written
   * - 0x0E94
     - Spy records sent, counted when the last word of a record is accepted
   * - 0x0E98
     - Spy selections dropped because the buffer was busy
   * - 0x0E9C
     - Spy selections dropped because the record did not fit
   * - 0x0F00
     - ``COUNTER_CLEAR`` (WO): writing 1 to bit 0 clears every counter
   * - 0x0F40 + 4 s
     - Match grants of seed type ``s``, 32 bits, saturating

Every counter but the spy counters holds an event's counts from cycle 730 of the
event. A counter incremented in the cycle of a clear is cleared. The grant
counters add the passes granted to the requesters of each seed type, one event
at a time, so the shares of the arbiter can be read in operation.

Constant tables
---------------

Bank ``b`` occupies 0x4000 + 0x2000 b to 0x5FFF + 0x2000 b. Each entry is one
word, right aligned. Unused bits read as 0.

.. list-table::
   :header-rows: 1

   * - Offset
     - Table
     - Bits
   * - 0x0000 + 4 L
     - ``radius[L]``, L = 0..5
     - 12
   * - 0x0018
     - ``edge_band``
     - 13
   * - 0x001C
     - ``z_band``
     - 14
   * - 0x0020
     - ``min_layers``
     - 3
   * - 0x0024
     - ``q_chi2_tight``
     - 16
   * - 0x0028
     - ``q_chi2_loose``
     - 16
   * - 0x002C
     - ``q_hits``
     - 3
   * - 0x0040 + 4 s
     - ``weight[s]``, s = 0..10
     - 4
   * - 0x0080 + 32 s + 4 f
     - Seeding cuts of type ``s``: f = 0 ``pair_dphi``, 1 ``pair_dz``, 2 ``gap_base``, 3 ``rinv_max``, 4 ``z0_max``
     - 16, 16, 13, 17, 17
   * - 0x0080 + 32 s + 4 f
     - Triplet cuts of type ``s`` = 8..10 (displaced build only): f = 5 ``trip_dphi``, 6 ``trip_dz``, 7 ``d0_max``
     - 16, 16, 17
   * - 0x0200 + 128 s + 4 i
     - ``gap_recip[s][i]``, i = 0..31
     - 18
   * - 0x0800 + 32 s + 4 L
     - ``win_phi[s][L]``
     - 16
   * - 0x0A00 + 32 s + 4 L
     - ``win_z[s][L]``
     - 16
   * - 0x0C00 + 64 r + 4 s
     - ``match_quota[r][s]``
     - 5
   * - 0x0E00 + 64 r + 4 s
     - ``fit_quota[r][s]``
     - 4
   * - 0x1000 + 4 L
     - ``var_phi[L]``
     - 24
   * - 0x1020 + 4 L
     - ``var_z[L]``
     - 24
   * - 0x1040 + 32 s + 4 k
     - ``cov_init[s][k]``, k = 0..3 for rinv, phi0, tanl, z0
     - 24
   * - 0x1050 + 32 s
     - ``cov_init[s][4]`` for d0 (displaced build only)
     - 24
   * - 0x1200 + 4 r
     - ``region_cap[r]``
     - 7
   * - 0x1400 + 4 i
     - ``fit_recip[i]``, i = 0..255
     - 18
   * - 0x1800 + 4 L
     - ``d0_proj[L]`` (displaced build only)
     - 18
   * - 0x1880 + 32 s + 4 f
     - Triplet gains of type ``s`` = 8..10 (displaced build only): f = 0 ``d0_gain``, 1 ``rinv_corr``, 2 ``phi0_corr``
     - 16

The tables marked for the displaced build are unmapped in the prompt build. Like
every other table, they have two banks and change only by a swap.

The default constant set of the displaced build differs from that of the prompt
build in the values below. The other entries of types 8 to 10 are those that the
default constant set already holds for them. The match quotas need 14 passes per
region, so every requester keeps its whole quota (112 passes in all).

.. list-table:: Default constants of the displaced build
   :header-rows: 1

   * - Table
     - Value
   * - ``weight[s]``
     - 1 for every type
   * - ``match_quota[r][s]``
     - 8, 8, 12, 12, 0, 0, 0, 0, 8, 4, 4 for types 0 to 10, in every region
   * - ``fit_quota[r][s]``
     - 1, 1, 3, 3, 0, 0, 0, 0, 2, 1, 1 for types 0 to 10, in every region
   * - ``trip_dphi[s]``
     - 748, 849, 1111 for types 8, 9, 10
   * - ``trip_dz[s]``
     - 6432, 10034, 6990
   * - ``d0_max[s]``
     - 2560 (20 mm) for types 8, 9, 10
   * - ``d0_gain[s]``
     - 7088, 11274, 5717
   * - ``rinv_corr[s]``
     - 16084, 9351, 12717
   * - ``phi0_corr[s]``
     - 9267, 7032, 8445
   * - ``z0_max[s]``
     - 14549, 24010, 12110 for types 8, 9, 10
   * - ``win_phi[8][L]``
     - 334, 130, 77, 147, 270, 555 for L1 to L6
   * - ``win_phi[9][L]``
     - 606, 272, 147, 147, 270, 510 for L1 to L6
   * - ``win_phi[10][L]``
     - 220, 101, 77, 153, 270, 510 for L1 to L6
   * - ``win_z[8][L]``
     - 2930, 1730, 453, 4042, 6432, 9819 for L1 to L6
   * - ``win_z[9][L]``
     - 10330, 8011, 5434, 4042, 4676, 10034 for L1 to L6
   * - ``win_z[10][L]``
     - 1613, 1023, 453, 3235, 4676, 6990 for L1 to L6
   * - ``cov_init[s][4]``
     - 65536 for types 0 to 7, 261051 for types 8 to 10
   * - ``d0_proj[L]``
     - 185751, 120346, 85446, 62828, 49678, 39558 for L1 to L6

The match windows, ``trip_dz`` and the ``z0`` cut of the triplet types bound the
stub errors as the triplet carries them into each layer, because the entries that
the default set holds for these types assume a pair seed. The configured ``d0``
range of the displaced build is ``|d0| <= 20`` mm, the default ``d0_max``. The
prior of ``d0`` is 1 mm for a pair type and eight times the triplet's own ``d0``
resolution for a triplet type. Both are limited so that ``d0`` adds at most a
quarter of the range of ``S11`` in the first update.

Bank swap
---------

Exactly one bank is active. New events take the active bank into their
descriptor and use it in every step until their constants release. A bank is in
use when it is the active bank, when a swap to it is pending, or when an event in
flight (started and not yet released) carries it. An event holds its bank in use
through cycle 800 of the event. Writes to a bank in use fail with
``pslverr_o``. Reads of either bank always succeed.

Software writes the shadow bank and writes 1 to ``SWAP``. The request completes
in the APB access cycle ``t``. The constants check then runs on the shadow bank:

.. list-table::
   :header-rows: 1

   * - Code
     - Check
   * - 1
     - For every region, the fit quotas of the instantiated seed types sum to at most 12
   * - 2
     - Every instantiated weight is at least 1, and ``NumRegions * sum(weight)`` is at most 112
   * - 3
     - The region caps sum to at most 64
   * - 4
     - With ``NumSeedTypes * 4 > G``, every instantiated weight ``w`` has
       ``k * w + min(w, G - k * W) <= 4``, where ``G = 112 / NumRegions``,
       ``W = sum(weight)`` and ``k = floor(G / W)``

Code 4 keeps the grant shares equal to the weights under saturation. Every
requester with a full seed buffer needs four passes per event, and the grant
sequence of a region is periodic with period ``W``, so a requester of weight ``w``
receives at most ``k * w + min(w, G - k * W)`` passes in one event. When that can
exceed four, the requester runs out of seeds in some events and its share falls
below its weight. With eight seed types and eight regions the rule accepts weights
of at most 2, of at most 3 when the weights sum to 13, and of at most 4 when they
sum to 14. With the eleven seed types of the displaced build it accepts every
weight set that code 2 accepts.

If a check fails, the swap is refused. It shows pending through cycle ``t + 2``,
and from cycle ``t + 3`` ``STATUS`` bits 7:4 hold the lowest failing code, the
pending bit is clear and ``IRQ_STATUS`` bit 2 is set. Otherwise
the swap stays pending until the next slot start ``c`` with ``c >= t + 3``, and
the event of that slot (or the next non-empty slot) is the first to use the new
bank. At that slot start the banks exchange roles, the pending bit clears,
``STATUS`` bits 7:4 become 0 and ``IRQ_STATUS`` bit 1 is set. A swap also takes
effect while the block is not aligned (``STATUS`` bit 0 clear), at the cycle
``t + 3``.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - A swap request while one is pending
     - Ignored. The pending swap is unchanged
   * - A swap request completing in cycle 71 of a slot
     - Takes effect at the slot start after the next one
   * - A write to the shadow bank while a swap is pending
     - Fails with ``pslverr_o``, because the pending bank counts as in use
   * - A write to ``CTRL``, ``LINK_EN`` or ``ALIGN_CFG`` completing in cycle 0 of a slot
     - The slot takes the values from before the write
   * - A counter increment in the cycle of a clear
     - The counter is cleared
   * - ``IRQ_STATUS`` write clearing a bit that is set again in the same cycle
     - The bit stays set
   * - Two units reporting in the same cycle
     - Both reports are counted
   * - A write to a spy register completing in cycle 0 of an event
     - The event takes the values from before the write. A write to ``SPY_EVERY`` restarts the count after that event is counted
   * - A readout record completed while a spy segment is being sent
     - The record waits for the end of the segment
   * - Two candidate rows of one region and bank in one cycle
     - Both are stored. The row of grant ``2c + 1`` is written later, by the bound of
       the capacity table, and admission reads the same rows either way
   * - An admission read of a candidate page and a write of a waiting row of it
     - They never meet, because every row of an event is written before admission
       reads its first row

Capacities
==========

.. list-table::
   :header-rows: 1

   * - Limit
     - Value
     - Counted as
   * - Stubs per link per event
     - 72
     - Frame error beyond it
   * - Copies per memory per arrival cycle
     - 4
     - Router port truncation
   * - Copies per memory per event
     - 32
     - Router budget truncation
   * - Band copies per memory per arrival cycle
     - ``ceil(f / 2)`` in the lower band and ``floor(f / 2)`` in the upper band, of
       the ``f`` ports that the primary copies leave
     - Router port truncation
   * - Copies of one edge band per memory per event
     - 4
     - Router budget truncation
   * - Pairs per engine per event
     - Issue cycle 47
     - Pair truncation
   * - Seeds per engine per event
     - 16
     - Seed-buffer truncation
   * - Match passes per event
     - 112 (448 seeds)
     - Match truncation per requester
   * - Fit candidates per region
     - 12, split by the fit quotas
     - Fit truncation per requester
   
   * - Tracks per region
     - ``region_cap``
     - Region-cap drops
   * - Tracks per event
     - 64
     - Output overflow
   * - Candidate rows waiting for a write, per region
     - Half the rows of a page, 16 (22 in the displaced build)
     - Never exceeded, written by cycle 355 (361 in the displaced build)
      * - Confirming stubs per triplet pair (displaced build)
     - 1
     - Not counted, the best one is taken
   * - Late triplets per engine per event (displaced build)
     - 4
     - Seed-buffer truncation

   * - Spy records kept
     - 1
     - Spy busy drop
   * - Raw words per spy record
     - 1,914
     - Spy size drop

The displaced build has 88 seeding engines, 88 requesters at the match arbiter
(``q = region * 11 + s``) and 176 candidate positions per region. Its other
capacities are those of the prompt build.

Formal assumptions
==================

The proofs of the stub router and of the match arbiter drive the unit inputs
freely, except for the assumptions below. Each one follows from the schedule, the
reset or the constants check, and each has a cover that the proof run must reach,
so no assumption removes the case it describes. Cycle counts are taken at the
rising edge that samples the input.

.. list-table::
   :header-rows: 1

   * - Unit
     - Assumption
     - Why it holds at the ports
     - Cover
   * - Both
     - ``rst_ni`` is low in the first cycle
     - The block has no defined state before its first reset
     - ``reset_released``: reset is released
   * - Router
     - ``win_route_i.start`` comes at least 72 cycles after the previous one
     - Window starts are fixed offsets from cycle 0 of an event, and an event
       starts at most once per 72-cycle slot
     - ``start_back_to_back``: a start exactly 72 cycles after the previous one
   * - Router
     - ``replay_valid_i`` is high only in the 72 cycles that begin 2 cycles after a
       window start
     - The link unpacker replays each page once, starting ``ReplayLatency`` cycles
       after the router window start
     - ``replay_last_cycle``: a stub on the last link in replay cycle 71
   * - Router
     - In those 72 cycles, ``replay_cycle_i`` counts 0 to 71
     - The unpacker presents the arrival cycle of the row it replays
     - ``replay_last_cycle``
   * - Arbiter
     - ``start_i`` comes at least 72 cycles after the previous one
     - The match window of an event opens once per slot
     - ``start_back_to_back``: a start exactly 72 cycles after the previous one
   * - Arbiter
     - Every ``weight_i`` is at least 1 at ``start_i``
     - The weights come from the active bank, and the constants check refuses a
       bank with a zero weight (code 2)
     - ``weight_one``: a start with the weight of seed type 0 equal to 1

The constants, the stub words, the seed counts and quotas, the event numbers and
the bank bits are unconstrained. Reset may be asserted again at any cycle.
