============
Verification
============

Reference model
===============

The reference model (``dv/model/gct_model_pkg.sv``) computes the expected result
of one slot from what the link ports carried during that slot, the constants bank
of the event and the state carried between events, which is the event number and
the arbiter pointer and credit. Every rule of the interface specification is
applied in closed form, from the tag vote and the link checks through routing,
seeding, the grant sequence, matching, admission, the Kalman fit, duplicate
removal and ranking to the header and track words and the readout record. The
model never follows the pipeline of the block, so its results do not depend on
cycle timing. It also returns the stored stubs, seeds, candidates and fitted
tracks of the event and the counter increments, which lets a unit test check a
single step.

The model has no notion of time. The testbench finds the alignment cycle, calls
the model once per slot, swaps the banks at the slot where a swap takes effect,
and keeps the registers, the counters and the readout FIFO. Page drops under
backpressure are applied by the scoreboard, which removes the words of a dropped
event and sets the page drop bit of its readout record.

Spy capture has a model of its own (``dv/model/gct_spy_model_pkg.sv``). It takes
the spy registers at cycle 0 of every valid event, the link error mask at the early
decision and the truncation flags and page decision at the late one, and keeps each
kept record with the cycle in which it was kept and the cycle in which its last
word was accepted. Whether the buffer is busy depends on when the readout stream
accepts words, which is stimulus, so that cycle is given to the model by the
scoreboard. The raw section is built from the captured link ports with the link
enables of each cycle, and the track section and readout record from the slot's
results with the page drop applied.

Testbench
=========

The top-level testbench (``dv/tb/tb_top.sv``) holds one ``gct_top`` of the
build chosen by ``TB_BUILD`` (section "Displaced build"), a link driver for each of the 24 links, an APB master, a
sink on each output stream and a scoreboard. The clock runs at 450 MHz. A cycle is
counted at the rising edge that samples the ports, so the cycle of a word is the
cycle in which the block sees or presents it. Every test runs with
``+verilator+rand+reset+2`` and with assertions enabled.

.. list-table:: Files
   :header-rows: 1

   * - File
     - Contents
   * - ``dv/tb/tb_pkg.sv``
     - Register map, CRC, tag vote, constant table map and check, event and frame classes, stub generator, stub file reader and writer, and the block state of the scoreboard
   * - ``dv/tb/tb_link_driver.sv``
     - Link driver, one instance per link
   * - ``dv/tb/tb_apb_master.sv``
     - APB master
   * - ``dv/tb/tb_stream_sink.sv``
     - TREADY source for one output stream, with the AXI4-Stream hold assertions
   * - ``dv/tb/tb_scoreboard.sv``
     - Port monitor, reference model calls and every output check
   * - ``dv/tb/tb_top.sv``
     - Design instance, clock, reset, watchdog, tests and test selector
   * - ``dv/tb/tb_track_log.sv``
     - Writer of every accepted header and track word to the file given by ``+TRACKS=<file>``
   * - ``dv/tb/tb_rules_pkg.sv``
     - Closed-form rules of the interface specification for one event, from routing to the header, track words and readout record, written without the reference model
   * - ``dv/tb/tb_corner.svh``
     - Corner tests checked against those rules, their port capture and their cover points, included in ``tb_top``
   * - ``dv/tb/tb_bad_link.svh``
     - Bad-link tests, their port capture, link checks of the failing link and cover points, included in ``tb_top``
   * - ``dv/tb/tb_probe.svh``
     - Tests of the register map, the constants check, the limits, stream patterns, interrupts, link enables, the run bit, reset values, swap positions and the counter clear, included in ``tb_top``
   * - ``dv/tb/tb_types.svh``
     - Boundary flood, grant counter and fairness tests, included in ``tb_top``
   * - ``dv/tb/tb_displaced.svh``
     - Displaced track, latency and constant table swap tests, included in ``tb_top``
   * - ``dv/tb/tb_spy.svh``
     - Spy capture tests, their packet capture of both streams and the comparison of every spy record with the link words sent, the track stream and the readout records, included in ``tb_top``

Link drivers
------------

A test builds a list of events and queues the frame of every link for every
event, so consecutive events fill consecutive slots. A list queued while the
links are idle and the block is aligned starts at the next slot boundary. The
driver places the header with the event tag in cycle 0, each stub in its arrival
cycle and the trailer in the cycle of the last stub, or in cycle 1 when the last
stub arrives in cycle 0. A trailer delay moves the trailer later. The trailer
carries the CRC-32 of the header and of every stub up to and including the
trailer cycle. Data lines carry random values while their valid is low. Faults
are set per link and per event.

.. list-table:: Link faults
   :header-rows: 1

   * - Fault
     - What the link sends
   * - Bad CRC
     - The trailer with bit 0 of the CRC inverted
   * - Corrupt last word
     - The last stub up to the trailer with bit 56 inverted after the CRC is taken
   * - Wrong tag
     - A header whose tag has bit 0 inverted
   * - Missing header
     - No header. The CRC then covers the stubs only
   * - Missing trailer
     - No trailer
   * - Spurious header
     - A second header in cycle 1, or in cycle 2 when the trailer is in cycle 1
   * - Spurious trailer
     - A second trailer in cycle 71, or in cycle 1 when the first trailer is in cycle 71
   * - Stub after trailer
     - The trailer one cycle before the last stub, or an extra stub in cycle 71 when the link has fewer than two stubs
   * - Idle insertion
     - The stubs from a given cycle on moved later by a number of idle cycles, as far as cycle 71 allows
   * - Silent link
     - No word at all

Event sources
-------------

The generator places straight-line chains, which is the helix model of seeding
and matching, using the radii, bands and cuts of the default constant set. A
chain has one stub on each of L1 to L6 at the layer radius, with phi and z linear
in r. The phi slope is at most 2.5 phi units per r unit, inside the ``rinv_max``
cut of 2.97. The L1 and L2 stubs of a chain of seed type 0 or 2 lie below
``-(z_band + 16)``, those of the other seed types above ``z_band + 16``, and the
line crosses r = 0 within 600 z units of z = 0. The L3 to L6 stubs are moved off
the line by up to one phi unit, and in z by up to 4 units on L3 and 100 units on
L4 to L6. A chain keeps every stub at least 64 phi units inside the edge bands of
one region, except a boundary chain, which has every stub inside the edge band on
one side. Noise stubs take a random layer, phi and z within 6000 z units, and an
r within 8 units of the layer radius. Stubs go to random free link cycles, and a
full event fills all 72 cycles of every link.

A typed chain is found first by its own seed type. It leaves out the layers that
would give a lower seed type a pair, and its stubs carry no z offset, because a
pair with a strip stub projects z too coarsely for the pixel windows and its
candidate would keep a hit mask of its own.

.. list-table:: Layers of a typed chain
   :header-rows: 1

   * - Seed type
     - Layers with a stub
   * - 0, 1
     - L1 to L6
   * - 2, 3
     - L2 to L6
   * - 4
     - L3 to L6
   * - 5
     - L2, L4, L5, L6
   * - 6
     - L1, L3, L5, L6
   * - 7
     - L1, L2, L4, L6, with the L1 stub below the z band and the L2 stub above it

A stub file describes one slot per block. Tags and stub words are hexadecimal,
and the link and cycle are decimal. Lines starting with ``#`` are ignored.

.. code-block:: text

   event 5a5
   stub 3 0 0123456789abcdef
   stub 17 12 fedcba9876543210
   end
   empty

APB master
----------

Transfers are queued. A transfer requested at a rising edge has its setup phase in
the next cycle, and the bus changes at falling edges, so a transfer requested at
the edge that completes the previous one follows it without an idle cycle.
``PSTRB`` and ``PPROT`` carry random values. Every access is checked against the
``PSLVERR`` the test expects and against its wait states, none for registers and
constant tables and two for counters.

Stream sinks
------------

Each sink asserts that TVALID, TDATA and TLAST hold while a word waits.

.. list-table:: TREADY modes
   :header-rows: 1

   * - Mode
     - TREADY
   * - High
     - Held high
   * - Random
     - High in each cycle with a set probability
   * - Stretch
     - Alternating low and high stretches of random lengths within set limits
   * - Low
     - Held low
   * - Windows
     - High only in listed cycle ranges
   * - Periodic
     - Low in the first cycles of every period, counted from a given cycle

Scoreboard
----------

The scoreboard keeps its own copy of ``CTRL``, ``LINK_EN``, ``ALIGN_CFG``,
``IRQ_ENABLE`` and both constant banks. A write that completes without
``PSLVERR`` takes effect from the next cycle, and a constant write is passed to
the model with ``set_const``. While the run bit is set and no event is in flight,
the first cycle with a majority header becomes cycle 0 of slot 0 and ``align`` is
called on the model. The tests send no header within eight cycles of setting the
run bit. Every slot is captured from the link ports as a ``slot_in``, with the
enables and the threshold of its cycle 0, and ``run_slot`` is called after cycle
71. The model must find the same slot valid and the same tag as the scoreboard's
own vote.

The track stream is checked in every cycle. The header of an event is due in its
cycle 1024, or in the cycle after the previous event's last word is accepted if
that is later. Each later word is due in the cycle after the previous word is
accepted. TVALID must be high exactly while a due word is waiting, and TDATA and
TLAST must equal the model's word. When the sink has held TREADY high for the
whole test, every header must appear in cycle 1024.

The page of event ``n`` is checked in its cycle 720. The page is still occupied
when the last event that took page ``n mod 8`` has a word that was not accepted
before cycle 720, so a last word accepted in cycle 720 itself makes event ``n``
a page drop. A dropped event is removed from the expected stream and counted. Its
readout record is expected with tracks sent 0, no region-cap drops or overflow,
the output truncation flag clear and the page drop bit set. Its region-cap drops
and overflow are not added to the counters, because the report of a dropped event
has no cap or overflow counts.

Readout records are compared word by word, in event order, with ``TLAST`` on
word 3 only. A record that never arrives, because the next record belongs to a
later event or the test ends, counts as dropped. The scoreboard does not model
the write in cycle 729 and takes it to lie between cycles 720 and 1024 of the
event, so a wrong drop when the FIFO is full in cycle 720 and has room by cycle
729 is not caught. A record may be dropped only if fewer than four FIFO words
were free in cycle 720, and must be dropped if fewer than four were free in
cycle 1024. The free words follow from the records written before it and the
words accepted.

A swap request is checked against the constants rules when it completes in cycle
``t``. If it passes, the banks exchange at the first slot start at or after
``t + 3``, where ``swap`` is called on the model before that slot is captured.
Without slot timing the exchange happens in cycle ``t + 3``. A bank is taken to be
in use from cycle 0 to cycle 800 of every event that carries it, and the tests
keep their bank writes away from these boundaries.

While ``rst_ni`` is low and in the two cycles after it rises, ``PREADY``, both
TVALID outputs and ``irq_o`` must be low and no APB access may complete. The
scoreboard then clears its state and calls ``reset`` on the model. An APB access
started in reset must complete in the first cycle after reset ends.

At the end of a test the links fall idle, both sinks are set high and the outputs
drain. Every counter of the instantiated seed types is then read and compared with
the sum of the model's increments, saturated at 16 bits, or at 32 bits for the
grant counters. The page drops and the
readout records dropped and written are compared with the scoreboard's own counts.
``STATUS``, ``IRQ_STATUS``, ``EVENT_COUNT`` and ``irq_o`` are checked last.
``EVENT_COUNT`` is expected to count the non-empty slots since reset.

The scoreboard also keeps ``SPY_CTRL``, ``SPY_TAG``, ``SPY_EVERY`` and the spy
bits of ``IRQ_ENABLE`` and ``IRQ_STATUS``, and calls the spy model at cycles 0, 88
and 720 of every valid event. A readout packet whose first word has kind 2 must be
the next segment of the held spy record, compared word by word with its segment
word and ``TLAST``. The readout record of an event is written before the early
decision that follows its cycle 720, so a spy segment may not start after cycle
738 of an event whose readout record is still waiting. The two cycles allow for
the FIFO write and the choice of the next packet. Once a held record's event has
passed the end of its formatter window (cycle 792), the stream may not stay idle
for more than 16 cycles, unless the next segment holds words of the track section.
Such a segment may wait for the formatter until cycle 1024 of the event, when the
header is presented on the track stream, and then also for no more than 16 idle
cycles. A segment that meets no low ``ro_tready_i`` must end within 64 cycles of
its first word. Spy drops are counted in the cycle of their decision. A
read of ``SPY_STATUS`` is not judged at a change of the buffer state, nor within 17
cycles of a late keep, which shows only after the readout record write.

Corner tests
------------

The tests named ``corner_*`` take no expected value from the reference model.
``dv/tb/tb_rules_pkg.sv`` holds a second, smaller implementation of the
closed-form rules, written from the interface specification alone: routing,
seeding, matching, admission, the fit arithmetic, duplicate removal, ranking and
the header, track words and readout record of one event. It grants every eligible
seed and stops a test in which a region needs more than its 14 grants, because it
does not follow the grant loop. A corner test compares the words at the ports with these
rules while the scoreboard compares them with the model, so a rule that the model
and the design get wrong in the same way fails the corner test. Every corner test
first checks that its stimulus reaches the corner, and fails if it does not.

On the two-type build, each corner test was run with seed 1 on copies of the
tree in which one rule of the reference model or of the block state was changed,
against a behavioural stand-in of ``gct_top`` that shared the wrong rule with the
scoreboard. The stand-in and the copies are not part of the tree, and the check
was not repeated at eight seed types.

.. csv-table:: Wrong rules caught, seed 1, two-type build, commit ``bf77c1b``
   :header-rows: 1
   :delim: |

   Test | Rule changed in the copy | Corner test | Older test of the same corner
   ``corner_boundary`` | A candidate with a secondary innermost stub is not dropped as a guest | Fails, no guest in the record | ``boundary`` passes
   ``corner_range_edges`` | The tracklet ``rinv`` wraps to 18 bits instead of saturating | Fails, 11 tracks in the header instead of 10 | ``range_edges`` passes
   ``corner_empty_between`` | The port limit is five copies per memory and cycle instead of four | Fails, router counts of the first saturated event | ``empty_between_full`` passes
   ``corner_crc_last_word`` | A link that fails keeps its stubs | Fails, port truncation flag set in the header | ``crc_last_word`` passes
   ``corner_swap_last_cycle`` | A swap takes effect at the first slot start one cycle after the request | Fails, event 3 carries the new helix | ``swap_last_cycle`` fails too, on the pending bit

Each corner test has one cover point in ``dv/tb/tb_corner.svh``, and ``make
coverage`` lists them with those of the RTL. The hits below are of the two-type
build at commit ``bf77c1b``, from the five corner tests alone (``make
tb-<test> COVERAGE=1`` with seed 1, then ``make coverage``). That report fails on
the missing data of the other tests and on the file targets. The hits were not
counted at eight seed types.

.. list-table:: Cover points of the corner tests
   :header-rows: 1

   * - Cover point
     - Reached when
     - Hits
   * - ``cover_boundary_guest_once``
     - A readout record shows one track sent and at least one guest
     - 15
   * - ``cover_parameter_at_range_edge``
     - A track word carries ``rinv``, ``phi0``, ``tanl`` or ``z0`` at a limit of its range
     - 13
   * - ``cover_empty_between_saturated``
     - A header of zero tracks and no flags, presented in cycle 1024, lies between two headers with the router budget flag
     - 1
   * - ``cover_crc_last_word_recovered``
     - A header with one link error bit, whose link sent its trailer with a bad CRC in the cycle of its last stub, is followed by a header without errors
     - 1
   * - ``cover_swap_in_last_cycle``
     - A swap request completes in cycle 71 of a slot
     - 1

The run of ``tb-corner_range_edges`` at commit ``bf77c1b`` saturates z
projections at both limits and an L6 phi projection at its maximum, and the hit
masks of the track words follow the saturated values. The report of that run
counts no hit on the two saturation arms of ``sat_par`` in
``rtl/gct_match_proj.sv``, and the RTL was not examined to find out why.

Two limits are not checked, because no port can show them. A seed whose inner stub
is a primary copy has a stored azimuth of at least 0 and ``|rinv|`` of at most
131071 after the cut, so its ``phi0`` is at least -131040. A seed below that has a
secondary inner stub and is always dropped as a guest. Output overflow needs more
than 64 tracks after the region caps, and the constants check keeps the caps at 64
in total.

Bad-link tests
--------------

The tests named ``bad_link_*`` check that a link failing in every event costs
only its own stubs. Their events come from the event generator, 20 events of 8
prompt tracks with pT between 2 and 50 GeV and pile-up filling every memory to 10
of its 32 entries, drawn with ``SEED``. The generator sends the stubs of region
``r`` on link ``3r`` (L1 and L3), ``3r + 1`` (L2 and L4) or ``3r + 2`` (L5 and
L6), and these layer groups name the tests. The interface specification gives a
link no layers, so the groups are those of the generator. The region of the
failing link is drawn from the seed and moves by three from one group to the next,
so seed 1 fails links 21, 7 and 17 and seed 2 links 15, 1 and 11. The plusarg
``+REGION=<r>`` sets the region instead.

Each test runs the same events twice from reset, with the same random header bits
31:12, trailer delays and idle insertion on every link. In run A the link fails in
every event. In run B it sends no stub, and its header and trailer come in the
cycles that its frame would take without the failure, with the correct tag and
CRC. The scoreboard compares both runs with the reference model.

.. list-table:: Failures
   :header-rows: 1

   * - Tests
     - Link in run A
     - Counter
   * - ``bad_link_tag_l1l3``, ``_l2l4``, ``_l5l6``
     - Wrong tag in every event
     - Header (cause 0)
   * - ``bad_link_crc_l1l3``, ``_l2l4``, ``_l5l6``
     - Bad CRC in even events, corrupt last word in odd events
     - CRC (cause 1)
   * - ``bad_link_frame_l1l3``, ``_l2l4``, ``_l5l6``
     - Missing trailer, spurious header, spurious trailer and stub after trailer in turn
     - Frame (cause 2)

A port monitor applies the link checks of the specification to the failing link
and must find the injected cause in every event of run A and no cause in run B.
The link's three counters are read over APB in cycle 36 of every slot, from slot 0
until 17 slots after the last event. In run A the counter of the injected cause
must rise by exactly one between consecutive reads, in as many consecutive slots
as there are events, and stay unchanged otherwise. In run B all three must read 0.
The link error mask of every header and readout record must hold exactly the
link's bit in run A and be zero in run B. The runs are then compared word for
word, the headers and the first readout record words with the link's error bit
masked and the other words in full. Every counter except the link's own three,
``STATUS``, ``IRQ_STATUS`` and ``EVENT_COUNT`` must also be equal after the
outputs have drained. The interface specification has no per-link flag register
and no interrupt for a link failure, so the link's flag is checked as its bit of
the error mask, and the interrupt status only as equal in both runs.

A test fails as void when an event has no stub on the failing link, or when the
reference model gives the same words for every event whether the link passes with
its stubs or sends none. On seeds 1 and 2 of the two-type build (commit
``06d7d83``), between 18 and 20 of the 20 events changed with the link's stubs.

.. list-table:: Cover points of the bad-link tests
   :header-rows: 1

   * - Cover point
     - Reached when
   * - ``cover_bad_link_tag``
     - A header leaves with the link's error bit, and the port monitor saw the link's wrong tag or missing header in that event
   * - ``cover_bad_link_crc``
     - The same with a CRC mismatch
   * - ``cover_bad_link_frame``
     - The same with a framing failure

Every test counts the hits of its own cover point and fails unless every event
of run A hits it. ``make bad-link-long`` runs the nine tests with 200 events each
on ``SEED`` (1 by default) and the links of region 0 unless ``BAD_LINK_REGION``
is given, outside ``make test``. Link 0 is the one whose tag decides the vote
whenever it passes.

Test plan
=========

The tests are listed in ``dv/tb/tests.txt``. ``make test`` runs each of them on
seed 1, and ``make seeds`` on seeds 1 to 10. Every test ends with the counter, status and interrupt checks of
the scoreboard. Every spy test also reads the three spy counters and ``SPY_STATUS``
after the drain, and compares every spy record received with the link words sent
to its event (raw section, with the link enables of each cycle), with the packet
of the same event on the track stream (track section) and with the readout record
of the event on the readout stream. The number of records received must equal the
number the model kept. Tests that need a seed type other than 0 and 1 to match and fit
load constants with match quotas of 8 and fit quotas of 2, 2, 2, 2, 1, 1, 1 and 1
for seed types 0 to 7 and weights of 2, 2, 2, 2, 2, 2, 1 and 1, which pass the
constants check. The outcome of ``make test`` is given in the section "Measured
results".

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``smoke``
     - Register reset values, ``PSLVERR`` on an unmapped read and on a write to ``ID``, four single-track events, then ``COUNTER_CLEAR``
   * - ``random``
     - 20 events of one to six chains and up to 80 noise stubs, with random header bits 31:12, trailer delays and idle insertion
   * - ``empty_between_full``
     - Full events with 48 chains each, separated by empty slots
   * - ``crc_last_word``
     - Full events in which the last stub of link 0, 11 or 23 is corrupted, so the link fails on its CRC while the other full links pass
   * - ``full_links``
     - Three events with 72 stubs on every link, 1728 per event
   * - ``boundary``
     - One typed chain of each seed type inside an edge band of region 0, 7, 3 or 4, found in two regions and sent once
   * - ``range_edges``
     - Every stub field at the edges of its range, layers 6 and 7, tags 000 and FFF, header bits 31:12 set, chains at the ``rinv_max`` cut and stubs on the edge and z bands
   * - ``spurious_header``
     - Headers on twelve links and on one link before alignment, neither aligning, then a wrong tag on link 0, a tag shared by links 1 to 13 only, and a second header on link 5
   * - ``link_errors``
     - Every link fault and a disabled link carrying a bad frame, then random faults
   * - ``late_header``
     - Link 3 without a header in cycle 0, with a header carrying the event tag in cycle 3, stubs in cycles 4 to 18 and its trailer in cycle 20, then link 3 with a header in cycle 0 and a second one in cycle 9. Link 3's header, CRC and frame counters must read 1, 0 and 1 after the first event and 0, 0 and 1 after a clear and the second. The late header is the word that leaves the CRC at its initial value, so the trailer matches whether or not the late header is taken into the CRC
   * - ``swap_last_cycle``
     - Shadow writes and read-back during traffic, a swap request completing in cycle 71, a second request while pending, writes to banks in use, the old bank freed after its last release, a refused swap and the swap interrupts
   * - ``backpressure``
     - A last word accepted in cycle 720 of the event eight slots later (dropped) and one cycle earlier (kept), then random and long track stream stalls against the drop rule
   * - ``readout_backpressure``
     - Readout stream held low for long stretches while the track stream stays on time, records dropped and counted, and the readout drop interrupt
   * - ``readout_fifo_edge``
     - Readout stream held low until the FIFO is full, then four words accepted from cycle 760 of event 17 and four from cycle 700 of event 19, whose record must then be written
   * - ``readout_isolation``
     - 20 events of one to eight chains and up to 40 noise stubs with random framing, run twice from reset with the track stream's TREADY high. In the first run the readout TREADY stays high. In the second it is low for 3,000 to 6,000 cycles at a time with 20 to 300 cycles high between, until the last track word has left and one stall has reached 3,000 cycles. The accepted track words, their last flags and their cycles from alignment must be equal in both runs, the first run must drop no record and the second at least one. ``make readout-long`` runs it with 200 events outside ``make test``
   * - ``reset_mid_traffic``
     - Reset while events are in flight, an APB read started in reset, then frames and an APB write in the first cycle after reset, and a new alignment
   * - ``swap_first_cycle``
     - Shadow writes during traffic that change every track word, a swap request completing in cycle 0 and a second one in cycle 70 while it is pending, both taken at the next slot start, a request in cycle 69 taken at the next slot start, and writes to the active, pending and old bank refused with their values read back
   * - ``single_tracks``
     - One typed chain per event, two of each seed type and two in every region, each chosen through the model to give one track, sent with its own region and type
   * - ``central_track``
     - A track whose L1 and L2 stubs lie inside the z band, seeded in both halves and sent once as a type 0 track after one merge, in four regions. The chains are chosen through the model, because a chain found by a strip pair on a hit mask of its own may win the duplicate removal
   * - ``last_cycle_stub``
     - Two chains with every stub in cycle 71, where each link sends its only stub and its trailer, and six copies for one memory in cycle 71, of which the two on the highest links are refused
   * - ``reset_ports``
     - Reset while words wait on both streams, then in the first cycle after reset an APB write of the run bit started in reset completes, both TREADY rise and every link sends a header, which does not align because the run bit counts from the next cycle
   * - ``isolation``
     - One event sent after a flood of region 2 with 24 chains of random seed types and again after a quiet event in region 6, meeting a different pointer or credit of the arbiter in some region (by the model), with equal headers and track words
   * - ``merges``
     - Two events of 40 chains near z = 0, five per region, where every chain is seeded in both halves and gives a track after the merge
   * - ``corner_boundary``
     - Fifteen chains in the edge bands of five regions, one per event, three in each region (seed type 0, seed type 1 and a chain inside the z band). Each is sent once by its home region with the home phi0, and the record and the guest and merge counters show the guests and merges that the rules give. The rules must give at least one guest to the region below a chain in a lower edge band, which pairs the copies in its upper band, none to the region above a chain in an upper edge band, and at least one merge for a chain in the z band. Every word of each event is also compared with the rules
   * - ``corner_range_edges``
     - Fourteen seed pairs that put ``rinv``, ``tanl``, ``phi0`` and ``z0`` exactly at, above and below their 18-bit limits, z projections past both limits with a stub only in the window of the saturated value, an L6 phi projection past its maximum with a stub only in the window of the wrapped value, a phi0 update that saturates in the fit and layer chi-squares at their clamp. Both events are compared word for word with the rules, with constants that make the fit move only phi0 of type 0 and match quotas of 0 for seed types 2 to 7
   * - ``corner_empty_between``
     - An event without stubs between two saturated events, in which regions 0 to 3 overflow their L1 and L2 memories and regions 4 to 7 carry 14 chains of seed types 0 and 1, more than the fit quotas and region caps take. The empty event's header of zero tracks comes in cycle 1024, and both neighbours are compared word for word, 32 tracks each with the full fit, with their router, pair, seed-buffer and fit truncation and cap drops also read from the counters
   * - ``corner_crc_last_word``
     - A corrupted stub in cycle 71 of one link, together with its trailer, between two clean events. The router counts of that event are those of the other links alone, the link flag and its CRC counter are set, and the next event counts the link's stubs again
   * - ``corner_swap_last_cycle``
     - A swap request completing in cycle 71, between banks that differ in ``gap_recip`` (1/16 lower in the new bank) and ``var_phi`` (four times higher), so the same stubs give another seed helix and another fit. Both banks match and fit every seed type. Event ``n`` of eight carries a typed chain of seed type ``n`` in region ``n``, chosen through the rules to give one track of that seed type with a different helix in each bank. The events up to the next slot keep the old helix, and the event of the slot start after that takes the new one. Every word of each event is also compared with the rules of its bank
   * - ``bad_link_tag_l1l3``, ``_l2l4``, ``_l5l6``
     - 20 generated events run with one link of the layer group failing on its tag in every event and again with the link sending empty frames. Equal words with the link's error bit masked, the bit set in every header and record, the header counter rising by one for every event
   * - ``bad_link_crc_l1l3``, ``_l2l4``, ``_l5l6``
     - The same with the link failing on its CRC, by a bad trailer and by a corrupted last stub, and the CRC counter rising for every event
   * - ``bad_link_frame_l1l3``, ``_l2l4``, ``_l5l6``
     - The same with the link failing on its framing, by a missing trailer, a spurious header, a spurious trailer or a stub after the trailer, and the frame counter rising for every event
   * - ``apb_map``
     - Every address from 0x0000 to 0x0FFC after reset, after writes to every read-only and unmapped address of that range, and while events run, against the register tables: reset values, wait states, ``PSLVERR`` and a zero read at unmapped addresses (cause 3 of each link, seed types 11 to 15, 0x0EA0 to 0x0EFC and one address in 128 above), counters of the seed types that are not built reading 0, the grant counters of seed types 8 to 10 among them, and a write of 0 to ``COUNTER_CLEAR``. The spy registers and ``IRQ_ENABLE`` are written eight times with random values and read back at their widths
   * - ``apb_tables``
     - Every offset of bank 0 after reset, with ``PSLVERR`` at the offsets that hold no entry, every entry of bank 1 written with ones and read back at its width after all writes, bank 0 refusing writes while active, and both banks read while events run
   * - ``const_check``
     - 34 swap requests with the run bit clear, each rule of the constants check at and one over its limit (fit quotas summing to 12 and 13, ``NumRegions * sum(weight)`` of 112, 120 and 128, a zero weight of seed type 0 and of 7, caps summing to 64, 65 and 127), the weight rule of code 4 at its bounds on weight sets it accepts (4, 4 and six 1, 4, 3, 2 and five 1, 3, 3, 2, 2 and four 1, six 2 and two 1) and refuses (3 beside seven 1, 4, 2, 2 and five 1, 4, 2 and six 1, 5, 2 and six 1), 3, 2, 2, 2 and four 1 among the accepted sets, quotas and weights of seed types that are not built, and the lowest code of several failing rules, with the bank, pending bit, code, ``SWAP``, interrupt status and ``irq_o`` after each request. The bench's and the model's constants checks must give the planned code before each request
   * - ``limits``
     - Two events at and one over the port limit (four copies for one memory in a cycle, a copy of each neighbour's edge band among them, and z-band stubs that copy to both halves), the budget of 32, the pair issue deadline (47 and 48 pairs) and the seed buffer (16 and 17 seeds), then two events at and one over a fit quota, a region cap and a match quota of 5 set in bank 1 before the run, with fit quotas of 6 for seed types 0 and 1 and 0 for the others. The model's counts must show each event at its limit
   * - ``stream_patterns``
     - Track and readout TREADY low in every other cycle under events of 40 chains, low in cycle 1024 of every slot, low for 30 of every 73 cycles, and held low for 20 slots before a slow drain, with page drops of events that carry region-cap drops
   * - ``irq_run``
     - Alignment lost after two empty slots in a row and not after one (``ALIGN_CFG`` loss of 2), writes of zeros and of unused bits to ``IRQ_STATUS``, each bit cleared alone, swap done, swap refused and readout drop while events run, and ``irq_o`` against the status and enables at every read
   * - ``link_enable``
     - Enables and threshold changed between events: link 0 disabled with a wrong tag and another disabled link with a bad CRC, twelve links against a threshold of 13, a threshold of 0 with a different tag on every link, a threshold of 24 with one header missing, and the lowest twelve links disabled
   * - ``run_restart``
     - The run bit cleared in cycle 31 of a slot while events run, set again while events are in flight, so that the new alignment waits for cycle 1014 of the last event in flight (interface specification, section "Alignment and slots"), then a swap with the run bit clear and the run bit set again
   * - ``reset_state``
     - Reset with a swap pending, both banks changed, bank 1 active and spy capture of every event on, then every register, every entry of bank 0 and a sample of bank 1 at its reset value, and events after it
   * - ``swap_positions``
     - Twenty swap requests completing at distinct random cycles of the slot while events run, between banks that differ in every quality bit, each taken at the first slot start at least three cycles after it
   * - ``counter_clear``
     - A write of 0 and of every bit but bit 0 to ``COUNTER_CLEAR`` that clears nothing, a clear after a burst of busy events with link faults, then a clear at a random cycle inside a burst, after which each counter lies between the sums of the events wholly after the clear and of those with any step after it
   * - ``flood_boundary``
     - Four pairs of events, each a chain that leaves region A (2, 7, 5 and 0) for its neighbour B between L1 and L2 with every stub in the edge band and its L1 stub in A, once alone and once with every memory of B offered four times its budget. The L1 flood arrives before the chain, so B refuses its copy of the chain's L1 stub, and the flood of L2 to L6 arrives after it, so B keeps the chain's other stubs. Each chain is chosen through the model so that it is sent in both runs and, with the flood, B matches it from seed type 2 on L2 to L6, which B does not without the flood. In both runs exactly one word must share two stubs or more with the chain and no two words may share two stubs, and the words of every region but B that hold fewer than two stubs of the chain must be equal
   * - ``boundary_pileup``
     - One event of a track that crosses from region 7 into region 0 between L1 and L2, with its L1 stub inside region 0's edge band, and a pile-up L2 stub of region 0 beside the track's L2 stub, so region 0 seeds the track from seed type 2 and misses the copy of the L1 stub in its windows. Checked against the model, and no two track words of the event may share two or more stubs
   * - ``boundary_port_truncation``
     - 12 events, each of a track that crosses from region A into A + 1 between L1 and L2, with its L1 stub inside A + 1's edge band on link 10 and four other L1 stubs of A + 1 in the same z half on links 0 to 3 in the same cycle, so port truncation refuses A + 1's copy of the L1 stub. The checks of ``boundary_pileup``
   * - ``boundary_outside_band``
     - Four chains across a region edge whose L1 stub lies outside the neighbour's edge band, with quotas for every seed type and each chain chosen through the model so that the neighbour admits a candidate of it without its L1 stub. The checks of ``boundary_pileup``
   * - ``flood_edge_band``
     - 12 events of 14 random tracks and pile-up, 560 stubs on links 0 to 7, run from reset alone and again with 1,024 stubs in the upper edge band of one region on links 8 to 23 from cycle 0, 128 for each of its memories. Every run is checked against the model, and the track words of every other region must be equal in both runs
   * - ``flood_band_own_stubs``
     - 12 events in which region A + 1 takes four tracks of seed types 0 to 3 and pile-up that forms no pair, all at local phi 8192 and above and outside its upper edge band, at most 24 of its own stubs per memory and four per memory and cycle, on links 16 to 23. They run from reset alone and again with the flood of ``flood_edge_band`` in the upper edge band of region A on links 0 to 15. Every run is checked against the model, the track words of every region but A must be equal in both runs, and A + 1 must send tracks
   * - ``flood_band_interior``
     - Two runs from reset of one event: two L2 stubs of region 2 at local phi 20 and 40 and a track of L2 to L6 at local phi 8000 without an L1 stub, then the same words with 128 L3 stubs of region 1 at local phi 16324 to 16383 on links 8 to 23 in cycles 0 to 7. Region 2 must send the track as ``0x230`` in both runs with equal words
   * - ``boundary_no_l1``
     - One event of a track from region 7 towards region 0 with L2 to L6 in region 7 near the edge and no L1 stub, then 12 events of such tracks of random curvature near random edges, every stub inside both regions' edge bands and each chosen through the model so that it is sent. Each must be sent exactly once, and no two words may share two stubs
   * - ``flood_far_edge``
     - Two runs from reset of one event with both TREADY high: a track T without an L1 stub, with its L2 stub at local phi 39 of region 0 and its L3 to L6 stubs in the upper edge band of region 7, T's L3 stub on link 3 in cycle 0 beside three L2 stubs of region 0 at local phi 16300 to 16340 on links 0 to 2 and the rest on links 4 to 7 in cycle 2. The second run adds 128 L3 stubs in the lower edge band of region 1 (local phi 0 to 59) on links 8 to 23 in cycles 0 to 7, four times the budget of that memory. In each run exactly one word must share two stubs or more with T and no two words may share two stubs. The words that hold T and every word of regions 2 to 7 must be equal in both runs
   * - ``flood_band_places``
     - The runs of ``flood_far_edge`` with T alone on links 3 to 7 in cycle 2, so that copies of the flood reach the L3 memory of region 0 from cycle 0, before T's copy in cycle 2. The checks of ``flood_far_edge``
   * - ``flood_band_guest``
     - The runs of ``flood_far_edge`` with T moved 100 phi units lower, all of it in region 7, on links 3 to 7 in cycle 4, and a flood of 128 L1 stubs in the same places with z alternating in sign, so that region 0 refuses copies of the flood in both L1 halves. The checks of ``flood_far_edge``
   * - ``boundary_remote_truncation``
     - One event of the track of ``flood_band_guest`` and five L4 stubs of region 0 at local phi 8000 to 8400 on links 19 to 23 in cycle 10, of which the router refuses one by port truncation, checked in the model before the run. Exactly one word must share two stubs or more with the track, and no two words may share two stubs
   * - ``boundary_l1_across``
     - One event of a six-stub track on links 0 to 5 in cycle 2, its L1 stub at local phi 151 of region 3 and L2 to L6 in region 2 at local phi 16142 down to 13849, so region 3 holds copies of L2 and L3 alone. The checks of ``boundary_remote_truncation``
   * - ``grant_counters``
     - Grant counters at 0 after reset and refusing writes, three events of tracks and two saturated events on the default constants with at least 224 grants, a clear, then a swap while running to weights of 4, 4 and six 1 with match quotas of 31, after which three saturated events give every seed type 24 times its weight. The counters must equal the model's grants at every read
   * - ``apb_readback_saturated``
     - Saturated events in every slot while both banks are written in full in turn, with weight sets that pass the constants check, and every entry of both banks read back, writes to the bank in use refused, and swaps completing in cycles 71 and 0. Then four more swaps in cycles 71, 70, 1 and 36, each after new weights are written and read back, and both banks read back in full after the last swap
   * - ``counter_saturation``
     - 46 events in which every link sends an L3 stub of region 3 in every cycle, so the port limit refuses 20 of the 24 copies of each cycle, then 38 events of stubs on layer codes 6 and 7 only. The port truncation counter of that memory and the unrouted stub counter must read 65,535, and the model must take both past it
   * - ``fairness_quick``
     - Three saturated events on weights of 4, 3, 2 and five 1 with match quotas of 31, the form of ``make fairness`` (section "Measured results") with three events. Every engine must fill its seed buffer and every event take 112 grants, the counters must equal the model's grants, and each seed type's share must lie within 5 % of its weight share
   * - ``quota_flood``
     - The default bank with match quotas of 8 for seed types 4 to 7 in every region and fit quotas of 2 for types 0 to 3 and 1 for types 4 to 7 (0 for types 8 to 10 in the displaced build), which both constants checks must accept. For each of regions 2, 5 and 7, six events of 20 to 70 random chains of seed types 0 to 7 and pile-up, 560 stubs on links 0 to 7, run from reset alone and again with 1,024 stubs of chains inside that region, away from its edge bands, on links 8 to 23 from cycle 0. An event is taken only when its flooded form asks for more than 112 passes in all and the flooded region for more than its 14 grants. Every run is checked against the model, and the track words of the other regions must be equal in both runs
   * - ``spy_tag``
     - Spy register reset values and read-back and a refused write to ``SPY_STATUS``, then the tag rule on events 1, 3 and 5, the second match dropped as busy, and ``SPY_TAG`` changed between two events
   * - ``spy_every``
     - Every third event kept or dropped as busy, ``N = 0`` selecting none, and a write of ``SPY_EVERY`` completing in cycle 0 of event 10, which still counts under the old value
   * - ``spy_every_hold``
     - ``SPY_EVERY`` of 3 written with bit 1 clear, bit 1 set before the third event (kept), cleared and set again once the count has passed 3 (no selection), and a write of 2 that restarts the count
   * - ``spy_link_error``
     - A bad CRC, a corrupted last stub, a spurious header, a wrong tag and two faults in one event select, one selection is dropped as busy, and a disabled link stays out of the raw section and the error mask
   * - ``spy_link_enable``
     - A link enabled in cycle 30 of a tagged event, whose words enter the raw section from the cycle after the write, and the next event with the link enabled throughout
   * - ``spy_truncation``
     - Budget and port truncation and a page drop under a stalled track stream select late and are kept without raw words, and events without truncation are left alone
   * - ``spy_busy_drops``
     - Tag and every-event rules on every event while the first record is held, ``SPY_STATUS`` while it is held, and the spy drop interrupt set, cleared between two early decisions and set again
   * - ``spy_size_drop``
     - A full event with 1,915 raw words (size drop, then kept late without raw words), one with 1,914 (kept in 31 segments or more) and a busy drop behind it
   * - ``spy_backpressure``
     - Every rule on 30 events with floods and bad CRCs under readout stalls of 1,500 to 4,000 cycles, readout records and spy selections dropped, and the spy counters against the model
   * - ``spy_compare``
     - 24 events with random framing, link faults and floods under random backpressure on both streams and a disabled link, every kept record compared word for word
   * - ``spy_isolation``
     - 64 events of one to eight chains with random framing, floods and bad CRCs, run twice from reset with the track stream's TREADY high. The first run has spy capture off and the readout TREADY high. The second selects every event by every rule, holds the readout TREADY low until 2,000 to 2,500 cycles after cycle 1024 of the first event, and then low for 1 to 3,000 cycles at a time. The accepted track words, their last flags and their cycles from alignment must be equal, and one stall must reach 2,000 cycles. ``make spy-long`` runs it with 200 events outside ``make test``
   * - ``spy_track_section``
     - 30 events with both streams always ready and ``SPY_CTRL`` at 0x8, each of 0 to 40 chains and 0 to 200 pile-up stubs, four in five with five L3 stubs of region 2 in one cycle on links 0 to 4 (a port truncation), and events 2, 7, 12 and so on of 40 chains that give 39 tracks or more. Every kept record must leave whole by cycle 1024 of its event plus 70 cycles per segment and 40 more, ``SPY_STATUS`` is read in every slot, ``SPY_SENT`` and ``SPY_BUSY`` are compared with the model whenever the buffer is free during the reads, and ``SPY_STATUS`` must read 0 after the drain. A record of 39 tracks or more must be kept, and records must be kept up to the last events
   * - ``spy_every_full``
     - Every rule with ``SPY_EVERY`` at 3 and both streams always ready on 12 events of 0 to 40 chains and up to 1,500 pile-up stubs, event 2 of 40 chains that give 39 tracks or more and kept early with raw words, with the checks of ``spy_track_section``. ``make spy-full-long`` runs it with 120 events outside ``make test``
   * - ``spy_reset``
     - Reset while a spy segment is on the stream and the spy drop interrupt is set, a read of ``SPY_STATUS`` set up in the first cycle after reset, the spy registers, spy counters and interrupt bits at 0, then new events captured and compared

Displaced build
===============

``TB_BUILD=displaced`` builds the same testbench from ``rtl/gct_displaced.f``
into ``build/tb_displaced``, with ``Build = BUILD_DISPLACED`` and the reference
model of the displaced build. The define ``GCT_TB_DISPLACED`` selects the build in
``tb_pkg`` (``TbBuild``), from which the number of seed types of every loop, the
``BUILD`` value 0x00300B01 and the default constants follow. The scoreboard keeps
both banks of the tables of the displaced build (triplet cuts, ``cov_init[s][4]``,
``d0_proj`` and the triplet gains) beside the others, and hands them to the model
at every write. The build fails when ``rtl/gct_displaced.f`` does not exist.
Every ``make tb-<test>``, ``make readout-long`` and ``make fairness`` takes
``TB_BUILD=displaced``, and ``MEAS_BUILD=displaced`` selects that bench for the
measurements.

The quick tests of the displaced build are listed in
``dv/tb/tests_displaced.txt``. Besides the tests below, it runs ``smoke`` (which
reads the ``BUILD`` value), ``random``, ``full_links``, ``readout_isolation``,
``isolation``, ``grant_counters``, ``fairness_quick``, ``quota_flood``,
``late_header``, ``boundary_pileup``, ``boundary_port_truncation``,
``boundary_outside_band``, ``flood_edge_band``, ``flood_band_own_stubs``,
``flood_band_interior``, ``boundary_no_l1``, ``flood_far_edge``,
``flood_band_places``, ``flood_band_guest``, ``boundary_remote_truncation``,
``boundary_l1_across``, ``spy_track_section`` and ``spy_every_full`` of the
prompt build at eleven seed types. Chains of the bench's own generator have ``d0 = 0``, so the
displaced tracks come from the event generator (``--d0-max``). The grant tests use
weights of 3, 2 and nine 1, which sum to 14, so one round of the weights takes the
14 grants of a region. ``make fairness TB_BUILD=displaced`` runs the weight sets 11111111111,
21111111111, 22211111111, 41111111111 and 32111111111 with 1,000 saturated events
each.

.. list-table:: Tests of the displaced build
   :header-rows: 1

   * - Test
     - What it checks
   * - ``d0_tracks``
     - Six generated events of six tracks with ``|d0|`` up to 20 mm on ``SEED``, the ``BUILD`` register, and at least one sent track of a triplet type with ``|d0|`` of at least 1 mm (``make tb-d0_tracks``)
   * - ``boundary_displaced_pair``
     - One event of five stubs of a displaced track from the efficiency events whose L1 stub lies 4 phi units inside region 0, L2 to L5 in region 7, The pair seed of type 2 in region 7 projects the track into L1 inside region 7 and misses the copy of the L1 stub. The track must be sent exactly once
   * - ``boundary_displaced_l1``
     - One event of a track of about 2 mm of ``d0`` that crosses from region 7 into region 0 between L1 and L2, its L1 stub 33 phi units below the edge, then 128 events, each a track of 1 to 8 mm of ``|d0|`` of either sign whose L1 stub lies within 150 phi units of a random edge and whose stubs lie inside both regions' edge bands. Each must be sent exactly once, and no two words may share two stubs
   * - ``boundary_late_triplet``
     - One event of a track of about 4 mm of ``d0`` on links 0 to 5 in cycle 2, L1 to L4 in region 3 (local phi 13970 to 16353) and L5 and L6 in region 4 (local phi 860 and 1947), so that the L3 and L4 pair of region 3 finds its third stub only among the copies of its upper band. The checks of ``boundary_remote_truncation``
   * - ``boundary_displaced_across``
     - One event of a track of about 12 mm of ``d0`` on links 0 to 5 in cycle 2, L1 and L2 in region 2 (local phi 267 and 176) and L3 to L6 in region 1 (local phi 16216 down to 14285). The checks of ``boundary_remote_truncation``
   * - ``latency``
     - Two rounds of an event without stubs, a full event of 48 chains, an event whose region 3 or 4 takes four times the budget of every memory with 24 chains in it, a full event with region 6 flooded, and an empty slot. Every header must leave exactly 1,024 cycles after the event's cycle 0 with TREADY high, the event without stubs must send no track and every flooded event must truncate
   * - ``swap_tables``
     - Bank 1 loaded before the run with a copy of bank 0 that differs in every table the tracks depend on: radii, bands, ``min_layers``, quality cuts, weights, seeding cuts, ``gap_recip``, match windows, match and fit quotas, measurement variances, ``cov_init``, region caps and ``fit_recip``, and in the displaced build the triplet cuts, triplet gains, ``cov_init[s][4]`` and ``d0_proj``. At least half of the events must give other words on the two banks in the model. Swap requests then complete at slot positions 0, 71 and ten others at random while events run, each after the previous swap is taken. ``make swap-tables-long`` requests a swap at all 72 positions

The flooding isolation of the displaced build is measured by ``make
meas-isolation MEAS_BUILD=displaced``, which floods triplet type 8 in the quick
form and every one of the eleven seed types at full size. A triplet type is
flooded in its inner, outer and third memories, and its isolation row needs as
many flood tracks with all three seeding stubs stored as the match quota asks
for. Efficiency and fit accuracy are measured by ``make measure
MEAS_BUILD=displaced``, with the targets of the requirements: an efficiency of at
least 90 % over the configured ``d0`` range at 60 % of the stub budgets, and an
RMS of each of the five parameters no more than 5 % above that of the
double-precision fit on 500 events.

``make test`` adds the displaced build when ``rtl/gct_displaced.f`` exists and
``make tb-displaced-elab`` elaborates ``gct_top`` with ``Build = BUILD_DISPLACED``
in slang, which takes about a second.
It then builds the second bench and runs the tests of
``dv/tb/tests_displaced.txt`` and the three quick measurements of the displaced
build, named ``dtb-<test>`` and ``dmeas-<name>`` in the results. Otherwise it
prints a ``SKIP`` line with the reason. ``DISPLACED=1`` or ``DISPLACED=0`` sets
the choice without the check.

At commit ``e59504f`` the ten tests of the displaced build pass against the
reference model on seed 1 (``make tb-<test> TB_BUILD=displaced``), and so does the
quick isolation measurement, with region 2 and triplet type 8 of region 5 flooded.
The quick efficiency and fit measurements miss their targets, as the reference
model does on the same events: 27 of 32 tracks found (84.38 %, target 90 %) and
RMS ratios of 1.239, 1.206 and 1.174 for ``rinv``, ``phi0`` and ``d0`` (target
1.05). At commit ``f08bfa7``, ``ONLY="dmeas-efficiency dmeas-fit" DISPLACED=1
TB_SEEDS=1 PARALLEL=2 dv/run_tests.sh`` reports their bench steps as passed, so
the chip equals the model on these events, and their measure steps with the same
figures as known failures (section "Known issues"). At commit ``92f24ac``, after
the edge-band rules of the router, the seeding engines and admission, the quick
efficiency is 26 of 32 (81.25 %), with the chip equal to the model, and the fit
ratios are unchanged. The full-size runs of ``make measure MEAS_BUILD=displaced``
on the chip were not made.

Unit tests
==========

Every unit has a testbench of its own under ``dv/unit/``, each with a checker
written from the interface specification. Each generated engine array also has
unit-pulse traces at one, two and full size: a single stub, grant, candidate or
track is driven into one instance, and in every cycle only that instance may
respond, at the cycle the specification gives. ``make unit-<name>`` runs one test.

.. list-table::
   :header-rows: 1

   * - Unit
     - Tests
     - What runs
   * - Link unpacker
     - ``unpack``, ``unpack_pulse``, ``unpack_pulse_n1``, ``unpack_pulse_n2``
     - 500 link frames with every failure cause, vote in every cycle, replay contents. Pulses at 24, 1 and 2 links
   * - Stub router
     - ``router``
     - 40 events, every write, count and truncation report against a closed-form router that stores copies in (arrival cycle, class, link) order under the limits of 4 per cycle with the band shares of the ports left by the primary copies, 32 per event and 4 copies of each edge band per event. Directed events give secondary copies on low links with primary copies on high links of one memory in one cycle, twelve secondary copies into one memory followed by primary ones, a mix in which the band limit and then the budget of 32 refuse copies, a flood of the upper band in cycles 0 to 2 followed by a lower-band copy that must be stored, the reverse, and one cycle of 1 primary, 3 lower-band and 3 upper-band copies that stores 1, 2 and 1
   * - Stub memories
     - ``stubmem``, ``stubmem_n1``, ``stubmem_n2``, ``stubmem_macro``
     - Pulses at 64, 1 and 2 memories through both streams, and at 2 memories with the banks on the models of the ASAP7 register files
   * - Seeding engines
     - ``seed``, ``seed_types``, ``seed_pulse_1x1``, ``_1x2``, ``_2x1``, ``_8x2``, ``_8x8``, ``seed_triplet``, ``seed_pulse_1x9``, ``_1x11``, ``_2x11``, ``_8x11``
     - 192 events at full size (8 regions, 8 seed types) with the deadline, range edges, cuts at their limits, tracks through every seed type and late pairs per memory, and 144 events of seed types 0 to 7 in one region, against the reference model. Both banks are loaded before the first event, and events start at the slot rate except for drawn gaps of 15 to 40 cycles. An event whose kind needs a reciprocal table of its own waits for its writes while filler events on every table of the other bank take the slots, which makes about 60 % of the events fillers. Pulses at 1x1, 1x2, 2x1, 8x2 and 8x8 regions and seed types, one event per slot. Random pages hold primary copies and up to four copies of each edge band, and the closed-form engines take the inner stubs in fetch order. In a directed case of ``seed``, ``seed_types`` and ``seed_triplet``, an upper-band inner stub in the pair windows of 31 outer stubs lies below a primary inner stub with one partner, whose pair must be the first seed. In other directed cases every compatible pair holds a lower-band copy and no pair is formed, and four upper-band copies in every memory leave the seeds of the pairs of two primary copies in place while the lower band changes no seed. Every other pulse event makes the inner stub below the single pair an upper-band copy, which must not take a fetch cycle ahead of it. ``seed_triplet`` runs 63 events of the triplet engines of the displaced build. In its directed cases a pair of two primary copies whose window holds only an upper-band copy gives a late triplet written after the other triplets, six late triplets leave the last two truncated, and of three late triplets behind 15 others two find the buffer full. Its pulses run at 1x9, 1x11, 2x11 and 8x11, and every other triplet event without a replay counts a late triplet in cycle 85 of its window
   * - Projection and match
     - ``arb``, ``arb_sat``, ``arb_n2``, ``arb_t11``, ``arb_swap``, ``match``, ``match_n1``, ``match_n2``, ``match_n16``, ``cand_buf``, ``cand_buf_t11``
     - Grant sequence against the closed-form loop and the reference model over 400 to 1,000 events at 64 requesters (88 in ``arb_t11``), with the passes granted per seed type checked in every event. ``arb_sat`` saturates every requester for 1,000 events on each of four weight sets (all 1, 2 on types 0 to 3, 4 on types 0 and 1, and 4, 3, 2 on types 0 to 2, the others 1). ``arb_swap`` swaps banks that lower a weight below the carried credit (four regions, two match engines). ``match`` runs 200 events at eight seed types against the reference model, and the pulse benches trace every match engine at 1, 2 and 16 engines. ``cand_buf`` writes two rows of one region in one cycle (a pass pair of one seed type, then the last pass of type 0 with the first of type 1 while the first queued row waits, then two rows of another region while the first drains), then 200 events of the rows of all eight regions at eight seed types, zero to two a cycle, in random order or grouped by region so that the queue fills, while every region reads the other page at random rows, out of range ones included. ``cand_buf_t11`` runs the same at eleven seed types
   * - Admission and duplicate removal
     - ``admit``, ``admit_wide``, ``admit_t11``, ``dup``, ``dup5``, ``dupr_n1``, ``dupr_n2``, ``dupr_n8``
     - Admission against the model: guests of copies alone and candidates with a single primary copy, with an L1 copy or none and the L1 projection inside or outside the region, whose outcome the bench also checks without the model, guests beside the candidates they share stubs with, merges within a row, across rows and over all 128 positions, fit quotas per seed type, and twins of two seed types with one quota full (``admit``), and regions with more guests or merges than six bits hold (``admit_wide``). ``admit_t11`` runs the displaced build, 176 positions of eleven seed types with the ``cand5_t`` candidates, each with a ``d0`` of its own that twins do not share, and checks the ``d0`` of every admitted candidate. Duplicate removal within a region and between neighbouring regions: boundary copies decided by layers, by chi-square and by region (regions 7 and 0 included), tracks of regions two apart that both stay, ties of chi-square and ID, chains of removals within a region and across regions, shuffled slots and random events (``dup``), and the same at eleven seed types on ``fitted5_t`` tracks passed as vectors of their width (``dup5``). Pulses at 1, 2 and 8 lanes, each track with a copy in the next lane that is better, worse or tied by turns, and on every other pulse a copy in its own lane with fewer layers and a smaller chi-square
   * - Kalman fitter
     - ``kf``, ``kf_n1``, ``kf_n2``, ``kf_n8``, ``kf5``, ``kf5_n1``, ``kf5_n2``, ``kf5_n8``
     - 576 slots against a sequential implementation of the fit arithmetic, with saturation, table edges and interleaved banks. Directed slots take one update in L6 at the pT cut, the largest ``rinv`` and ``tanl`` (``p1`` and ``p2`` saturate), six-stub fits of low-pT helices with stubs on the exact circle, and a first update with ``det = 1``. ``kf5`` fits 1,536 slots in the eight lanes of the five-parameter fitter against a sequential implementation of its arithmetic, comparing the state, the 15 covariance entries and the layer chi-square after every pass. Its slots hold prompt, displaced and triplet seeds, ``d0`` beyond the configured range, ``r = 0``, saturation and table edges, and the ``d0`` column of ``cov_init`` is written over the table bus in both banks. The pulse benches ``kf5_n1``, ``kf5_n2`` and ``kf5_n8`` pass the records as vectors of their width
   * - Output formatter
     - ``format``, ``format5``, ``format_n1``, ``format_n2``, ``format_n8``
     - Ranking, caps, emission at E + 8 and the drop rule under long backpressure. The last flag must be low while no word is valid, and every run of fitted-track reads must follow a window start, read that window's page and take slots 0 to 11 on consecutive cycles. ``format5`` runs the same on ``fitted5_t`` tracks of all eleven seed types, passed as vectors of their width, and expects the ``d0`` of each track in its word
   * - Constants and control
     - ``ctrl_apb``, ``ctrl_seq``, ``ctrl_swap``
     - Every register, alignment and loss, strobe cycles, swaps and refused swaps, and a run bit set, cleared and set again back to back with a header majority in every cycle
   * - Monitor and readout
     - ``monitor``
     - Counters, the 32-bit grant counters, saturation, clear, readout records under long backpressure
   * - Reference model
     - ``model``
     - Checks against hand-worked values, among them eight seed types, a boundary chain fitted in two regions and sent once by the better fit, the link checks with a late and a second header, the weight check of code 4, the grant sequence of one region and of two regions with unused grants and a cut credit, and the grant counts, and the prediction of fit step 2 against the exact circle for ``|a| <= 0.31``. The router cases fill both edge bands past their budget of 4 and split the ports that the primary copies leave (1 primary, 2 lower-band and 1 upper-band copy of 7). Four upper-band copies below a region's own inner stubs leave the pairs of the own stubs in cycles 1 to 47, in a pair engine and in the pair stage of a triplet engine, and lower-band copies form no pair. Late triplets follow the other triplets, and the fifth is truncated. Guests hold no primary copy, and duplicates are removed across neighbouring regions, regions 7 and 0 included, by hit layers, chi-square and canonical ID. Boundary tracks without an L1 stub are sent once, with and without a flood of the neighbour's far edge band in L1 or L3, with equal words, and so are tracks that cross an edge in both builds

The prompt build of the units that carry the records of the displaced build is
compared with commit ``a16f740``, in which they took the prompt records only.
``dv/eqy/records/run.sh a16f740`` proves the admission lane, admission, duplicate
removal, both together (``gct_dupr``), the track load of the formatter and the
formatter, and ``dv/eqy/kf/run.sh a16f740 kf_lane`` proves the Kalman lane. Each
proof reads a unit with its submodules as black boxes and compares the inputs of
every black box as outputs (``expose -evert``), so a wrong connection into a
submodule fails it. At commit ``f339bdf`` the first five proofs pass. The
formatter proof fails, because spy capture added the copy of the output buffer
writes to the formatter's ports after ``a16f740``, so the gate has ports that the
gold lacks. The Kalman lane proof was started at the same commit and had not
ended after 15 minutes, so its result there is not known.

Running the tests
=================

The rules are in ``dv/tb/tb.mk``. ``make tb-build`` builds the testbench into
``build/tb`` from ``rtl/gct_prompt.f``, the reference model and ``dv/tb/tb_files.f``.
The bench is built only against the RTL. ``make tb-<test>`` runs one test on that
build with ``SEED`` (default 1), and passes when the simulation exits with 0 and
prints a line starting with ``PASS``. A test does not rebuild the bench, so
``make tb-build`` must run first. The tests are listed in ``dv/tb/tests.txt``, and
``make tb-tests`` runs them all.

.. list-table:: Plusargs
   :header-rows: 1

   * - Plusarg
     - Effect
   * - ``+TEST=<name>``
     - Selects the test, ``smoke`` by default
   * - ``+SEED=<n>``
     - Seeds the stimulus, 1 by default
   * - ``+CASE=<file>``
     - Stub file for the test ``case`` (``make tb-case CASE=<file>``)
   * - ``+DUMP=<file>``
     - Writes the events of the test as a stub file
   * - ``+TRACKS=<file>``
     - Writes every accepted header and track word to the file
   * - ``+VERBOSE``
     - Prints alignment, events, page drops and record drops
   * - ``+NO_FIT_CHECK``
     - Compares only the hit mask, canonical ID and zero bits of track words, for triage while the fit results differ
   * - ``+MAX_TRACKS=<n>``
     - Limits the chains of a generated event to ``n``
   * - ``+WATCHDOG=<n>``
     - Fails the test at cycle ``n``, 400,000 by default
   * - ``+REGION=<r>``
     - Region of the failing link in the bad-link tests

Regression runs
---------------

``make test`` builds every unit testbench and the top-level testbench once, and
runs each folder of ``dv/unit`` on seeds 1 and 2 (``SEEDS``) and each test of
``dv/tb/tests.txt`` and the three quick measurements on seed 1 (``TB_SEEDS``).
The top-level runs start first, the longest of them ahead of the others. ``make
seeds`` runs every unit and top-level test on seeds 1 to 10 and is not part of
CI. ``make unit-<name> SEED=<n>`` runs one unit test on one seed.

The seed is passed as ``+verilator+seed+<n>`` and ``+SEED=<n>``. It sets the
random initial value of every register and variable, and it seeds the stimulus
of the top-level testbench. The unit testbenches that draw their stimulus from a
seed parameter or from a generator of their own keep the same stimulus on every
seed, so for them a second seed changes only the initial values.

A run passes when the simulation exits with 0 and prints a line starting with
``PASS``. A failed build, a crash, a run without that line and a run stopped after
``RUN_TIMEOUT`` (1,800 s) fail, and every failure is reported with its seed.

The efficiency and fit accuracy measurements run as two steps with a result each
(``dmeas-efficiency.bench`` and ``dmeas-efficiency.measure``). The bench step runs
the generated events through the top-level bench and logs the track words, and it
fails like any other top-level run, so on every difference from the reference
model. The measure step runs ``dv/gen/measure.py`` on that log against the target,
and only after the bench step passed.

A failure listed in ``dv/known_failures.txt`` is reported as known and does not
fail the run. A row there names a test for every seed, or one seed of a test
(``unit-match.seed3``). A bench step is never excused, and a measure step only
when its bench step passed and ``measure.py`` marked a target ``MISSED``. The
builds and runs are scheduled by ``make`` from ``dv/run_tests.mk``, with as many
jobs as the machine has cores unless ``PARALLEL`` is set, and every run leaves
its log and a status line with its result, wall time and CPU time in
``build/results``. ``ONLY=<tests>`` runs the named tests alone, with the builds
that they need, and the name of a measurement selects both of its steps.

``make meas-fault-check`` copies ``Makefile``, ``dv`` and ``rtl`` to
``build/planted``, changes one line of the reference model there so that the
``z0`` of every track word differs from the chip, and runs ``dmeas-efficiency``
on seed 1 through ``dv/run_tests.sh``. It passes only when that run is reported
as failed and not as known. It is not part of CI. At commit ``f08bfa7`` it passes,
with both steps reported as failed. At commit ``654b14e``, where the row named the
whole run, the same planted fault is reported as the known miss, so the check
fails there.

``make ci`` runs ``make lint``, ``make elab`` and ``make formal`` one after the
other beside ``make test`` and ``make mutants``, to fill the cores that the last
jobs of each step leave idle. It ends with the line ``N passed, M failed``. A
missing tool, a step without its total line, a crash and a step stopped after
``STEP_TIMEOUT`` (3,600 s) count as failed, and the wall and CPU time of each step
are printed after its results. The CPU time of a step is taken in a subshell of its
own, so the side job of lint, elaboration and proofs is counted once.

In ``make ci`` a bench folder keeps only its binary and its logs once the bench is
linked (``KEEP_OBJECTS=0``), because the generated code and objects of every bench
and mutant copy would otherwise fill the disk. The ccache cache is kept in
``build/ccache``, so that a fresh clone with an empty HOME still reuses the
Verilator runtime objects and, in the mutant copies, the unchanged files of each
bench. The size of the build folder is sampled every 10 s, and the largest sample
is printed on the line that starts with ``disk``.

Measured results
================

Every figure of this section was measured on the prompt build from random
initial state with assertions enabled, and names its make target and commit.
Figures in cycles do not depend on the machine. The default constant set
(``gct_const_pkg``) gives seed types 0 to 3 match quotas of 12, 12, 16 and 16,
fit quotas of 2, 2, 4 and 4 and weights of 2, 2, 3 and 3. Seed types 4 to 7 have
weight 1 and no quota, so with these constants only seed types 0 to 3 find
tracks. Figures of the two-type build (release 1.0, seed types 0 and 1)
that have no eight-type counterpart are given in a table of their own.

.. list-table:: Eight seed types
   :header-rows: 1

   * - Item
     - Value
     - Conditions
     - Measured by
   * - Latency of the first word
     - 1,024 cycles for every event of every passing run
     - TREADY held high, events with and without tracks, empty events, full links, link errors, the top-level runs below
     - ``make test``, commit ``a16f740``
   * - Agreement of the top-level tests with the reference model
     - 52 of 52 tests passed, ``readout_isolation`` among them
     - Every test of ``dv/tb/tests.txt``, seed 1, in the CI run on a fresh clone
     - ``make test``, commit ``a16f740``
   * - Unit tests
     - 112 of 112 runs passed, ``cand_buf_t11`` among them
     - The 56 unit tests on seeds 1 and 2
     - ``make test``, commit ``a16f740``
   * - Efficiency
     - 98.52 % ± 0.14 % (7,848 of 7,966 tracks in acceptance, 50,470 tracks sent). Target at least 98 %, met
     - 1,000 events of 8 prompt tracks each, pile-up filling every memory to 20 of its 32 entries, seed 21, default constants
     - ``make meas-efficiency MEAS_SIZE=full``, commit ``a16f740``
   * - Efficiency, reference model alone
     - 98.52 % ± 0.14 % (7,848 of 7,966 tracks in acceptance). The chip's track log of the same 1,000 events equals the model's byte for byte
     - The same events
     - ``make meas-efficiency MEAS_ON=model MEAS_SIZE=full``, commit ``a16f740``
   * - Efficiency and tracks sent by two regions, reference model alone, router band classes, pairs from primary and upper-band copies, late triplets, guests without a primary copy and duplicate removal across neighbouring regions
     - 98.41 % ± 0.14 % (7,839 of 7,966 tracks in acceptance), met, and none of the 7,851 generated tracks that are sent is sent by two regions. The chip was not run on these events at this commit
     - The 1,000 efficiency events
     - ``make meas-efficiency MEAS_ON=model MEAS_SIZE=full``, commit ``354c90c``
   * - Efficiency and tracks sent by two regions of the displaced build, reference model alone, the same rules
     - 85.56 % ± 0.39 % (6,782 of 7,927 tracks in acceptance), missed (target 90 %), and none of the 6,844 generated tracks that are sent is sent by two regions. The same events gave 85.71 % (6,794) at commit ``3fb2459`` and 85.54 % (6,781) at commit ``c96c0c0`` (section "Known issues")
     - The 1,000 efficiency events of the displaced build
     - ``make meas-efficiency MEAS_ON=model MEAS_SIZE=full MEAS_BUILD=displaced``, commit ``354c90c``
   * - Boundary and edge-band tests on ten seeds
     - 300 of 300 runs passed
     - ``flood_edge_band``, ``flood_band_interior``, ``flood_band_own_stubs``, ``flood_far_edge``, ``flood_band_places``, ``flood_band_guest``, ``boundary_no_l1``, ``boundary_pileup``, ``boundary_port_truncation``, ``boundary_outside_band``, ``boundary_remote_truncation`` and ``boundary_l1_across`` of both builds, ``corner_boundary`` and ``flood_boundary`` of the prompt build, ``boundary_late_triplet``, ``boundary_displaced_across``, ``boundary_displaced_l1`` and ``boundary_displaced_pair`` of the displaced build, seeds 1 to 10
     - ``make tb-<test> SEED=<n>``, with ``TB_BUILD=displaced``, commit ``b175a1f``
   * - Boundary tracks sent by two regions
     - 0 of 7,966 tracks in acceptance. No target
     - The 1,000 efficiency events
     - ``make meas-efficiency MEAS_SIZE=full``, commit ``a16f740``
   * - Boundary tracks sent by two regions, edge tracks
     - 0 of 3,147 tracks in acceptance. No target
     - The 200 isolation events without a flood, with a track across every region edge
     - ``make meas-iso-base MEAS_SIZE=full``, then ``dv/gen/measure.py duplicates``, commit ``a16f740``
   * - Fit accuracy of ``rinv``
     - RMS 0.1788 against 0.1768 for the double-precision fit (10\ :sup:`-3` m\ :sup:`-1`), ratio 1.012. Target at most 1.05, met
     - 500 events of 8 prompt tracks each without pile-up, 3,983 matched tracks, seed 22
     - ``make meas-fit MEAS_SIZE=full``, commit ``a16f740``
   * - Fit accuracy of ``phi0``
     - RMS 0.0688 against 0.0678 mrad, ratio 1.015. Target at most 1.05, met
     - The same 3,983 tracks
     - ``make meas-fit MEAS_SIZE=full``, commit ``a16f740``
   * - Fit accuracy of ``tanl``
     - RMS 2.223 against 2.222 (10\ :sup:`-3`), ratio 1.000. Target at most 1.05, met
     - The same 3,983 tracks
     - ``make meas-fit MEAS_SIZE=full``, commit ``a16f740``
   * - Fit accuracy of ``z0``
     - RMS 0.846 against 0.846 mm, ratio 1.000. Target at most 1.05, met
     - The same 3,983 tracks
     - ``make meas-fit MEAS_SIZE=full``, commit ``a16f740``
   * - Isolation from a flooded region
     - No track word of another region changed in any of the 200 events, for each of regions 0 to 7 flooded in turn (5,737 to 5,800 tracks of the other regions compared per flood). Target no change, met
     - 200 events of 8 prompt tracks each and one track across every region edge, pile-up filling every memory to 10 of its 32 entries, seed 23. Each flood puts at least 128 copies in each of the eight memories of its region, sets all six truncation flags and changes the tracks of the flooded region in every event
     - ``make meas-isolation MEAS_SIZE=full``, commit ``a16f740``
   * - Isolation from a flooded seed type
     - No track word of another region changed in any of the 200 events, for each of seed types 0 to 7 of region 5 flooded in turn (5,737 tracks compared per flood). Target no change, met
     - The same events, with at least 128 copies in each memory of the seed type's pair in region 5 and at least 25 stored flood pairs of that type in every event (16 needed for four times the quotas of 12 and 16, capped by the seed buffer). All six truncation flags are set, and the tracks of region 5 change in 182 to 199 events. Seed types 4 to 7 have no match quota, so their floods fill the memories but ask the arbiter for no seed
     - ``make meas-isolation MEAS_SIZE=full``, commit ``a16f740``
   * - Isolation, reference model alone
     - No track word of another region changed in any event of the 16 floods. The chip's track logs of the run without a flood and of all 16 floods equal the model's byte for byte
     - The same events, 16 runs of 200 events against one run without a flood
     - ``make meas-isolation MEAS_ON=model MEAS_SIZE=full``, commit ``a16f740``
   * - Boundary flood
     - Region A's track words equal bit for bit with and without the flood. Passed
     - Four chains across a region edge, every memory of the neighbour region flooded to four times its budget, test ``flood_boundary``, seed 1
     - ``make test`` (``tb-flood_boundary``), commit ``a16f740``
   * - Isolation from a failing link
     - 9 of 9 tests passed
     - 20 events of 8 prompt tracks each, pile-up filling every memory to 10 of its 32 entries, a link of each layer group failing on its tag, CRC or framing in every event, seed 1
     - ``make test`` (``tb-bad_link_<cause>_<layers>``), commit ``a16f740``
   * - Isolation from a failing link, 200 events
     - Every word and counter equal to those of a run with the link sending empty frames, the link's error bit masked. The bit is set and the counter of the cause rises by one in every event. 9 of 9 tests passed, and between 196 and 200 of the 200 events change with the link's stubs
     - 200 events of 8 prompt tracks each, pile-up filling every memory to 10 of its 32 entries, links 0, 1 and 2 failing on their tag, CRC or framing in every event, seed 1
     - ``make bad-link-long``, commit ``a16f740``
   * - Isolation of the track stream from readout stalls
     - Every accepted track word equal, with its last flag and cycle, with and without stalls (1,077 words on seed 1, 1,071 on seed 2). 150 and 146 of the 200 records dropped in the stalled runs, none in the free runs
     - 200 events of one to eight chains, readout TREADY low for 3,000 to 6,000 cycles at a time (longest 5,792 and 5,601), seeds 1 and 2
     - ``make readout-long SEED=1`` and ``SEED=2``, commit ``a16f740``
   * - Isolation of the track stream from spy capture under readout stalls
     - Every accepted track word equal, with its last flag and cycle, with spy capture off and the readout stream free, and with every rule on every event and readout stalls (1,029 words). 15 spy records sent and 384 selections dropped in the spied run, 91 of the 200 readout records dropped
     - 200 events of one to eight chains with floods and bad CRCs, readout TREADY low for up to 3,000 cycles at a time after a first stall (longest 3,301 cycles), seed 1, about 35 s of CPU
     - ``make spy-long SEED=1``, commit ``403c108``
   * - Grant shares, weights 4, 4, 1, 1, 1, 1, 1, 1
     - 0.2857 for seed types 0 and 1 and 0.0714 for the others, equal to the weight shares (worst deviation 0.00 %). Target within 5 % of each weight share, met
     - 1,000 saturated events, match quotas of 31, every grant counter read over APB equal to the model's grants. One round of these weights takes the 112 passes, so every event gives each requester its weight
     - ``make fairness``, commit ``a16f740``
   * - Grant shares, weights 4, 3, 2, 1, 1, 1, 1, 1
     - 0.2857, 0.2143, 0.1429 and 0.0714 for the others, worst deviation 0.00 %. Met
     - 1,000 saturated events, otherwise as above. One round of these weights also takes the 112 passes
     - ``make fairness``, commit ``a16f740``
   * - Grant shares, weights 2, 2, 2, 2, 1, 1, 1, 1
     - 0.1667 for seed types 0 to 3 and 0.0833 for the others, worst deviation 0.01 %. Met
     - 1,000 saturated events, otherwise as above
     - ``make fairness``, commit ``a16f740``
   * - Grant shares, all weights 1
     - 0.1250 for every seed type, worst deviation 0.00 %. Met
     - 1,000 saturated events, otherwise as above
     - ``make fairness``, commit ``a16f740``
   * - Grant shares at the arbiter alone
     - Every share within 5 % of its weight share in each set. Passed on seeds 1 and 2
     - The four weight sets of ``make fairness``, 1,000 saturated events each, 64 requesters
     - ``make test`` (``unit-arb_sat``), commit ``a16f740``

.. list-table:: Two-type build, not measured at eight seed types
   :header-rows: 1

   * - Item
     - Value
     - Conditions
     - Commit and make target
   * - Backpressure on the track stream
     - 11 of 48 events dropped by the page rule, all as the rule predicts, and no word altered
     - Random and long TREADY low periods
     - ``81b755c``, ``make tb-backpressure``
   * - Backpressure on the readout stream
     - 28 of 60 records dropped and counted, track stream equal to the model
     - Readout TREADY held low for long periods
     - ``81b755c``, ``make tb-readout_backpressure``

In the fit accuracy run, the RMS of the chip's parameters against the
double-precision fit itself was 0.027 (10\ :sup:`-3` m\ :sup:`-1`), 0.0119 mrad,
0.053 (10\ :sup:`-3`) and 0.020 mm, and the ratios below and above 5 GeV were
0.997 and 1.013 for ``rinv`` and 1.002 and 1.016 for ``phi0``. The default
measurement variances follow the strip resolution of each layer, and the initial
covariance is eight times the seed resolution.

Run of ``make ci``
------------------

The target for ``make ci`` is 45 minutes on two cores, or 2,700 s. Each run below
was made by ``.ci/run`` on a fresh clone with an empty HOME. The two-core run, on
cores 0 and 1 of the eight-core machine (``taskset -c 0,1``), took 3,971 s and
7,893 s of CPU at commit ``e59504f``, so the target is missed. That run ended with
``301 passed, 2 failed``: ``unit-ctrl_disp`` failed on seed 2 because its bench
logged the table bus before the reset had taken effect, and the proof of M18 could
not read its sources because slang cannot black-box a module with a type
parameter. Both were mended in the bench and the proof file, with no change to the
RTL, and the run on six cores at commit ``95a49e3`` had only the M18 failure. A
run on all eight cores at commit ``77e0ee5`` took 1,219 s and 8,375 s of CPU and
ended with ``303 passed, 0 failed``. A run on all eight cores at commit
``e1c32fd`` took 1,731 s and 11,450 s of CPU and ended with ``345 passed, 0
failed``, with four steps failed as listed in ``dv/known_failures.txt``.
Lint, elaboration and the proofs run beside the tests, so the step times do not
add up to the total.

.. csv-table:: Runs of ``.ci/run`` (``make ci``)
   :header-rows: 1
   :delim: |

   Step | Two cores, ``e59504f``, time (s) | CPU (s) | Six cores, ``95a49e3``, time (s) | CPU (s) | Result at ``95a49e3``
   Lint, both builds | 146 | 98 | 169 | 96 | Passed
   Elaboration, both builds | 343 | 259 | 185 | 252 | Passed
   Formal proofs | 181 | 135 | 55 | 102 | 6 passed
   Tests, unit tests on seeds 1 and 2, top-level tests and quick measurements of both builds on seed 1 | 2,554 | 4,595 | 847 | 4,211 | 202 passed, 0 failed, ``dmeas-efficiency`` and ``dmeas-fit`` failed as listed
   Mutants | 1,417 | 2,806 | 490 | 2,808 | 92 passed, 1 failed (M18, mended since)
   Total | 3,971 | 7,893 | 1,337 | 7,469 | 302 passed, 1 failed

The two top-level benches take about 1,200 s of wall time each on two cores when
they are built side by side, which is where most of the time above the target
goes. The largest sample of the build folder was 2,289 MB in the six-core run.

Fit accuracy split
------------------

``make fit-split`` (``dv/gen/fit_split.py``) splits the fit accuracy into its
causes without the chip, in about two minutes. The tables below were measured on
the two-type build at commit ``93bb37a``, and ``make fit-split`` gives the same
figures to the last digit at commit ``a16f740``. The split
takes the events of ``meas-fit`` at full size (500 events, seed 22), seeds every
track in acceptance from its own L1 and L2 stubs with the tracklet arithmetic, and fits the same seed
and the same stored stubs in several ways. The stubs are those of the track's own
layers that the seed's region stores. Every ratio is the RMS of a fit against the
generated value over that of the least-squares helix fit used by ``meas-fit``.

.. list-table:: Fits
   :header-rows: 1

   * - Fit
     - Arithmetic
   * - Kalman fit in double precision
     - The steps of the fit arithmetic without rounding or saturation, with the same initial covariance, variances, update order, linear slopes and arcsine series. It is checked against a matrix form of the same filter to 10\ :sup:`-6` LSB
   * - Bit-true
     - The fit arithmetic as specified, written in Python from the specification
   * - Bit-true, one step group in double precision
     - The prediction (step 2), the covariance (steps 3, 4 and 12), the reciprocal (step 6), the gain (steps 7 to 10) or the state (step 11) without rounding or saturation, and the other steps bit-true
   * - Truncating
     - The bit-true fit without the rounding terms of steps 2 and 11. It gives the ratios of 1.056 and 1.146 that ``meas-fit`` measured on a fitter without them. The truncating rows with one group in double precision and with only step 11 truncating follow the same rule
   * - Double precision, initial covariance times 1024
     - The double-precision fit with a prior that carries almost no weight
   * - Double precision, exact slopes
     - The double-precision fit with the slopes of the exact circle in steps 3 and 4, which include the slope of ``z`` in ``rinv``
   * - Double precision, strip variances
     - The double-precision fit with the azimuth variances of the least-squares fit, which leave out the stub word LSB

The split measures the algorithm as the double-precision fit against least
squares, and the arithmetic as the bit-true fit against the double-precision one
with one step group at a time. A fit with a fifth parameter (``d0`` in the
displaced build) adds its entry to the state, covariance and gain groups, and the
split gives it a table of its own in the same form.

.. csv-table:: ``rinv``, RMS against the generated value over that of least squares
   :header-rows: 1
   :delim: |

   Fit | 2 to 3 GeV | 3 to 5 GeV | 5 to 10 GeV | 10 to 50 GeV | All
   Tracks | 73 | 172 | 383 | 3,329 | 3,957
   Least squares, RMS (10\ :sup:`-3` m\ :sup:`-1`) | 0.2076 | 0.2144 | 0.1675 | 0.1751 | 0.1769
   Kalman fit in double precision | 1.013 | 1.004 | 0.998 | 0.998 | 0.999
   Bit-true | 0.995 | 0.995 | 1.010 | 1.012 | 1.010
   Bit-true, prediction in double precision | 1.005 | 1.003 | 1.012 | 1.008 | 1.008
   Bit-true, covariance in double precision | 0.988 | 0.991 | 1.001 | 1.011 | 1.009
   Bit-true, reciprocal in double precision | 0.993 | 0.998 | 1.006 | 1.010 | 1.008
   Bit-true, gain in double precision | 1.012 | 1.009 | 1.023 | 1.008 | 1.009
   Bit-true, state in double precision | 0.987 | 1.003 | 1.003 | 1.004 | 1.004
   Truncating, bit-true | 0.998 | 1.052 | 1.104 | 1.053 | 1.056
   Truncating, prediction in double precision | 1.004 | 1.049 | 1.107 | 1.056 | 1.059
   Truncating, state in double precision | 1.007 | 1.011 | 1.010 | 1.005 | 1.006
   Truncating in step 11 only | 0.979 | 1.048 | 1.103 | 1.053 | 1.055
   Double precision, initial covariance times 1024 | 1.012 | 1.003 | 0.997 | 0.998 | 0.999
   Double precision, exact slopes | 1.000 | 1.003 | 0.997 | 0.998 | 0.999
   Double precision, strip variances | 1.017 | 1.002 | 1.001 | 1.000 | 1.001

.. csv-table:: ``phi0``, RMS against the generated value over that of least squares
   :header-rows: 1
   :delim: |

   Fit | 2 to 3 GeV | 3 to 5 GeV | 5 to 10 GeV | 10 to 50 GeV | All
   Tracks | 73 | 172 | 383 | 3,329 | 3,957
   Least squares, RMS (mrad) | 0.07356 | 0.0784 | 0.064 | 0.06757 | 0.06786
   Kalman fit in double precision | 1.016 | 1.004 | 0.998 | 0.999 | 0.999
   Bit-true | 1.010 | 0.996 | 1.012 | 1.015 | 1.014
   Bit-true, prediction in double precision | 1.002 | 1.017 | 1.025 | 1.014 | 1.015
   Bit-true, covariance in double precision | 0.993 | 0.992 | 0.997 | 1.014 | 1.011
   Bit-true, reciprocal in double precision | 1.006 | 0.998 | 1.012 | 1.012 | 1.011
   Bit-true, gain in double precision | 1.020 | 1.008 | 1.024 | 1.010 | 1.011
   Bit-true, state in double precision | 0.994 | 1.000 | 1.002 | 1.003 | 1.003
   Truncating, bit-true | 1.064 | 1.142 | 1.215 | 1.141 | 1.146
   Truncating, prediction in double precision | 1.059 | 1.114 | 1.181 | 1.115 | 1.120
   Truncating, state in double precision | 1.000 | 1.017 | 1.025 | 1.011 | 1.012
   Truncating in step 11 only | 1.003 | 1.107 | 1.162 | 1.099 | 1.103
   Double precision, initial covariance times 1024 | 1.015 | 1.004 | 0.997 | 0.999 | 0.999
   Double precision, exact slopes | 1.003 | 1.001 | 0.997 | 0.999 | 0.999
   Double precision, strip variances | 1.015 | 1.004 | 1.001 | 1.000 | 1.001

.. csv-table:: ``tanl``, RMS against the generated value over that of least squares
   :header-rows: 1
   :delim: |

   Fit | 2 to 3 GeV | 3 to 5 GeV | 5 to 10 GeV | 10 to 50 GeV | All
   Tracks | 73 | 172 | 383 | 3,329 | 3,957
   Least squares, RMS (10\ :sup:`-3`) | 2.256 | 2.152 | 2.101 | 2.239 | 2.223
   Kalman fit in double precision | 1.000 | 0.999 | 1.000 | 1.000 | 1.000
   Bit-true | 1.003 | 0.999 | 1.001 | 1.000 | 1.000
   Bit-true, prediction in double precision | 1.005 | 1.001 | 1.001 | 1.000 | 1.001
   Bit-true, covariance in double precision | 1.003 | 0.999 | 1.001 | 1.000 | 1.000
   Bit-true, reciprocal in double precision | 1.003 | 0.999 | 1.001 | 1.000 | 1.000
   Bit-true, gain in double precision | 0.997 | 0.998 | 1.001 | 1.000 | 1.000
   Bit-true, state in double precision | 1.001 | 1.001 | 1.000 | 1.000 | 1.000
   Truncating, bit-true | 1.005 | 1.001 | 1.004 | 1.001 | 1.001
   Truncating, prediction in double precision | 1.002 | 1.002 | 1.003 | 1.001 | 1.001
   Truncating, state in double precision | 1.004 | 0.998 | 1.001 | 1.000 | 1.000
   Truncating in step 11 only | 1.004 | 1.001 | 1.002 | 1.000 | 1.001
   Double precision, initial covariance times 1024 | 1.003 | 1.000 | 1.000 | 1.000 | 1.000
   Double precision, exact slopes | 0.998 | 0.999 | 1.000 | 1.000 | 1.000
   Double precision, strip variances | 1.000 | 0.999 | 1.000 | 1.000 | 1.000

.. csv-table:: ``z0``, RMS against the generated value over that of least squares
   :header-rows: 1
   :delim: |

   Fit | 2 to 3 GeV | 3 to 5 GeV | 5 to 10 GeV | 10 to 50 GeV | All
   Tracks | 73 | 172 | 383 | 3,329 | 3,957
   Least squares, RMS (mm) | 0.8576 | 0.8043 | 0.8142 | 0.8512 | 0.8458
   Kalman fit in double precision | 0.999 | 0.999 | 1.000 | 1.000 | 1.000
   Bit-true | 1.000 | 0.997 | 1.001 | 1.000 | 1.000
   Bit-true, prediction in double precision | 1.002 | 1.000 | 1.001 | 1.000 | 1.000
   Bit-true, covariance in double precision | 1.001 | 0.997 | 1.001 | 1.000 | 1.000
   Bit-true, reciprocal in double precision | 1.000 | 0.997 | 1.001 | 1.000 | 1.000
   Bit-true, gain in double precision | 1.002 | 0.997 | 1.001 | 1.000 | 1.000
   Bit-true, state in double precision | 1.001 | 1.000 | 1.000 | 1.000 | 1.000
   Truncating, bit-true | 1.017 | 1.006 | 1.000 | 1.003 | 1.003
   Truncating, prediction in double precision | 1.013 | 1.005 | 1.002 | 1.010 | 1.009
   Truncating, state in double precision | 1.001 | 0.998 | 1.001 | 1.000 | 1.000
   Truncating in step 11 only | 1.016 | 1.007 | 0.999 | 1.006 | 1.006
   Double precision, initial covariance times 1024 | 1.001 | 1.000 | 1.000 | 1.000 | 1.000
   Double precision, exact slopes | 0.998 | 0.999 | 1.000 | 1.000 | 1.000
   Double precision, strip variances | 0.999 | 0.999 | 1.000 | 1.000 | 1.000

The algorithm is within 1.6 % of least squares in every bin and within 0.1 %
overall. Its small excess below 3 GeV disappears with the exact slopes, and
neither the prior nor the variances change it.

Steps 2 and 11 round to nearest, which leaves offsets below 0.1 LSB and ratios
of 1.010 for ``rinv`` and 1.014 for ``phi0``. The remaining excess is the 18-bit
state, because the fit with step 11 in double precision is within 0.5 % of the
algorithm. In double precision, the covariance, reciprocal and gain steps each
change a ratio by less than 0.02 in any bin and by at most 0.003 overall.

In the truncating fit the arithmetic carries the whole excess, and step 11 almost
all of it. With step 11 in double precision the truncating fit falls from 1.056
to 1.006 for ``rinv`` and from 1.146 to 1.012 for ``phi0``, while the prediction
in double precision moves it by 0.003 and 0.026. The truncating shift of step 11
lowers every parameter by half an LSB per update on average, and the six updates
leave the fitted ``rinv`` 4.4 LSB and ``phi0`` 2.9 LSB below the least-squares
fit. The least-squares resolution is about 15 LSB of ``rinv`` and 5.7 LSB of
``phi0``, so the offset of ``phi0`` alone raises its RMS by about 12 %. The
truncation of ``a`` in step 2 adds a further 0.04 to ``phi0``.

``make fit-split CHIP=build/meas/full/fit.trk`` also compares the bit-true fit
with the chip's track words of a ``meas-fit`` run at full size, for the tracks
whose hit mask and region equal those of the rebuilt candidate. On the two-type
build at commit ``eca321a`` the bit-true fit equalled the chip for all 3,957
tracks. At commit ``a16f740`` it equals the chip for 3,880 of the 3,957 tracks,
so the check fails (section "Known issues").

Displaced reference fit
-----------------------

The ``d0`` accuracy of the displaced build is to be measured against
``helix_fit5`` in ``dv/gen/fit5.py``, a weighted least-squares fit of the five
parameters to the exact circle with impact parameter, in double precision. ``make
fit5-check`` fits 2,000 displaced tracks of the event generator and requires the
pull of every parameter to have a mean within 0.1 of 0 and an RMS between 0.9 and
1.1. It is not part of ``make ci``. The stubs carry the strip and pixel binning of
the generator and no multiple scattering, so the pulls test the fit and its error
model only. The displaced build itself has not been run.

.. list-table:: Pulls and resolution of the five-parameter fit
   :header-rows: 1

   * - Parameter
     - Pull mean
     - Pull RMS
     - Resolution (RMS)
   * - ``rinv``
     - -0.028
     - 1.005
     - 4.37e-4 m\ :sup:`-1`
   * - ``phi0``
     - -0.022
     - 1.005
     - 0.248 mrad
   * - ``tanl``
     - -0.043
     - 0.999
     - 2.25e-3
   * - ``z0``
     - 0.055
     - 0.998
     - 0.849 mm
   * - ``d0``
     - -0.016
     - 1.002
     - 63.5 µm

The conditions are seed 1, pT from 2 to 50 GeV, ``|eta| <= 1.2``, ``z0`` with a
spread of 50 mm, ``d0`` drawn evenly within 20 mm and a stub on every layer that
the track crosses inside the barrel. All 2,000 tracks were fitted. Measured by
``make fit5-check``, commit ``a16f740``.

Parameter ranges
================

The last column gives the sizes synthesized and timed alone by ``make -C syn
timing-<unit>``. ``make synth`` also synthesizes and times the whole prompt build
at full size (section "Synthesis and timing").

.. csv-table::
   :header-rows: 1
   :delim: |

   Parameter | Values simulated | Values elaborated by Yosys | Values synthesized and timed
   Links (``NumLinks``) | 1, 2, 24 | 24 | 24
   Memories (``NumMems``) | 1, 2, 64 | 64 | 1 (unit), 64 (router)
   Regions and seed types of the seeding array | 1x1, 1x2, 2x1, 8x2, 1x8, 8x8 | 2x8 (unit), 8x8 (top level) | 1x8
   Match engines | 1, 2, 16 | 16 | 1 (unit), 16 (arbiter)
   Regions of the match unit | 8 | 2 (unit), 8 (top level) | 8
   Kalman lanes | 1, 2, 8 | 2 (unit), 8 (top level) | 1
   Regions of admission and duplicate removal, lanes of the formatter | 1, 2, 8 | 8 | 8
   Seed types of the arbiter | 2 (proofs), 8, 11 | 8 | 2, 8, 11
   Seed types of the candidate buffer | 8, 11 | 8 | 8

``make elab`` checks each unit alone, the seeding, match and fitter units at two
instances of their arrays, and then the top level with its own connections. The
whole flattened design is not checked by Yosys, because its check of the two-type
build (commit ``dd5a8ca``) did not finish within 9.5 GB of memory. Combinational
loops across unit boundaries are found by Verilator, which flattens the whole
design in ``make lint`` and reports any loop.

Synthesis and timing
====================

Every unit of the prompt build is synthesized alone for ASAP7 and timed at the
slow corner by ``syn/timing.sh``. The unit is read from ``rtl/gct_prompt.f`` as
the top module with ``GCT_ASAP7_MACROS`` defined, so every RAM of more than 4,096
bits is built from register file macros (``fakeregfile_32x46`` or
``fakeregfile_64x64``). Yosys flattens the unit, builds multipliers as Booth arrays
and maps it with ABC onto the RVT cells of the SS libraries (0.63 V, 100 °C)
against the 2,222 ps cycle, without the cells that the layout flow does not use.
OpenROAD then buffers every net to at most 16 loads (``repair_design
-pre_placement``), and its OpenSTA checks setup against ``syn/constraints.sdc``.
The clock is ideal, wires carry no load and the recovery checks of the
asynchronous reset pins are left out, so only data pins are timed and the figures
hold before placement only.

A unit that would take too long to synthesize whole is built at a reduced size
from its own parameters: the seeding unit with one region of eight engines (one per
seed type), the match unit with one engine for its eight regions, the fitter with
one lane and the stub memories with one memory, each with its array logic. With
one match engine every candidate write comes on port 0, so synthesis removes the
queue of the candidate buffer, and the buffer is therefore timed alone at full
size. The arbiter is built at 2, 8 and 11 seed types (16, 64 and 88 requesters).

``make -C syn timing-<unit>`` writes the reports of one row into
``build/timing/<unit>``, and ``make -C syn timing-all`` runs every row and
collects the summaries. A run fails when a report is missing or one of its
figures cannot be read. ``make -C syn timing UNIT=<module> PARAMS="-G
<name>=<value>"`` times any other module or size. Cells and area are those of the
mapped netlist before buffering.

The rows of commit ``a16f740`` were measured at this release, one run at a time on a
machine shared with other jobs. The rows of commit ``b2f4540`` are of the two-type
build and were not run on the eight-type RTL. The link unpacker is unchanged since
that commit, but the package constants that it imports have changed. The arbiter at
two seed types was left out for lack of machine time. The router rows were measured
at commit ``f7626c1`` in the same way, and the router's timing at commit ``a16f740``
is not known. The row of seeding at commit ``91671c3`` was not run again after the
seeding engines took their band rules. The rows of commits ``db96523``, ``102cf8e``,
``dcf3823`` and ``37b3bb4`` hold the band rules of the router and the seeding
engines, admission by primary copies and duplicate removal across neighbouring
regions. The worst paths of the seeding and triplet engines start at inputs whose
logic those rules left as it was (``cuts_i`` and ``d0_gain``), and their slacks
between registers are 628.2 ps and 575.6 ps.

.. csv-table:: Units alone at the slow corner
   :header-rows: 1
   :delim: |

   Unit | Parameters | Cells | Flops | Macros | Area (µm²) | Worst slack (ps) | Measured by | Commit
   Link unpacker (``gct_unpack``) | Full size | 106,869 | 19,326 | 72 | 33,851 | 352 | ``make -C syn timing-gct_unpack`` | ``b2f4540``
   Stub memories (``gct_stubmem``) | ``NumMems`` = 1 | 329 | 64 | 16 | 1,365 | 1,287.4 | ``make -C syn timing-gct_stubmem`` | ``a16f740``
   Seeding (``gct_seed``) | ``NumRegions`` = 1, ``NumTypes`` = 8 | 605,910 | 67,916 | 8 | 78,061 | 548.6 | ``make -C syn timing-gct_seed`` | ``91671c3``
   Projection and match (``gct_match``) | ``NumMatchEngines`` = 1 | 431,288 | 44,615 | 224 | 107,395 | 419.5 | ``make -C syn timing-gct_match`` | ``a16f740``
   Candidate buffer (``gct_cand_buf``) | Full size | 638,240 | 45,136 | 224 | 120,830 | 401.6 | ``make -C syn timing-gct_cand_buf`` | ``a16f740``
   Match arbiter (``gct_match_arb``) | ``NumTypes`` = 2 (16 requesters) | 22,505 | 1,895 | 0 | 2,793 | 656 | ``make -C syn timing-gct_match_arb`` | ``b2f4540``
   Match arbiter (``gct_match_arb``) | ``NumTypes`` = 8 (64 requesters) | 104,146 | 7,888 | 0 | 12,751 | 579.5 | ``make -C syn timing-gct_match_arb_t8`` | ``a16f740``
   Match arbiter (``gct_match_arb``) | ``NumTypes`` = 11 (88 requesters) | 143,338 | 10,809 | 0 | 17,560 | 630.5 | ``make -C syn timing-gct_match_arb_t11`` | ``a16f740``
   Admission and duplicate removal (``gct_dupr``) | Full size | 715,569 | 92,833 | 0 | 93,944 | 996.9 | ``make -C syn timing-gct_dupr`` | ``37b3bb4``
   Duplicate removal (``gct_dup``) | ``NumRegions`` = 2 | 15,082 | 2,915 | 0 | 2,310 | 1,064.8 | ``make -C syn timing UNIT=gct_dup UNIT_PARAMS="NumRegions 2"`` | ``37b3bb4``
   Admission lane (``gct_admit_lane``) | Full size | 83,492 | 10,110 | 0 | 10,636 | 824.7 | ``make -C syn timing-gct_admit_lane`` | ``dcf3823``
   Admission lane (``gct_admit_lane``) | ``NumTypes`` = 11 | 78,630 | 10,161 | 0 | 10,543 | 808.1 | ``make -C syn timing UNIT=gct_admit_lane PARAMS="-G NumTypes=11"`` | ``14e6330``
   Control and constants (``gct_ctrl``) | Full size | 26,325 | 4,327 | 2 | 10,448 | 111.3 | ``make -C syn timing-gct_ctrl`` | ``8c698bd``
   Monitor and readout (``gct_monitor``) | Full size | 144,327 | 17,959 | 0 | 19,066 | 787.5 | ``make -C syn timing-gct_monitor`` | ``a16f740``
   Kalman fitter (``gct_kf``) | ``NumLanes`` = 1 | 252,530 | 24,190 | 20 | 38,793 | 439.0 | ``make -C syn timing-gct_kf`` | ``a16f740``
   Output formatter (``gct_format``) | Full size | 207,681 | 35,506 | 18 | 33,210 | 869.0 | ``make -C syn timing-gct_format`` | ``a16f740``
   Router memory slice (``gct_router_mem``) | One memory | 15,720 | 640 | 0 | 1,582 | 760.1 | ``make -C syn timing UNIT=gct_router_mem`` | ``db96523``
   Stub router (``gct_router``) | Full size | 802,698 | 42,478 | 0 | 83,048 | 908.3 | ``make -C syn timing-gct_router`` | ``f7626c1``
   Seeding engine (``gct_seed_engine``) | ``SeedType`` 0 | 52,416 | 5,462 | 1 | 6,854 | 487.0 | ``make -C syn timing UNIT=gct_seed_engine`` | ``102cf8e``
   Triplet engine (``gct_seed_triplet``) | ``SeedType`` 8 | 91,513 | 9,942 | 1 | 12,240 | 126.8 | ``make -C syn timing UNIT=gct_seed_triplet`` | ``102cf8e``

.. csv-table:: Worst path of each run at commit ``a16f740``
   :header-rows: 1
   :delim: |

   Run | Worst slack (ps) | Start | End
   ``timing-gct_ctrl`` (commit ``8c698bd``) | 111.3 | Input ``paddr_i[3]`` | ``u_const_regs.loaded_q[1177]_reg``
   ``timing-gct_cand_buf`` | 401.6 | Input ``wr_region_i[5]`` | ``slot_row_q[7][1000]_reg``
   ``timing-gct_match`` | 419.5 | Input ``stream_i[16000]`` | ``u_array.g_engine[0].u_engine.seed_x_row_q[0][252]_reg``
   ``timing-gct_kf`` | 439.0 | ``u_update.u_gain.g_q[27]_reg`` | ``u_update.u_gain.pk_hi_q[299]_reg``
   ``timing-gct_seed`` | 568.1 | Gap reciprocal register file of seed type 4 | ``u_calc.prod_phi_q[35]_reg``
   ``timing-gct_match_arb_t8`` | 579.5 | ``credit_q[1]_reg`` | ``upto_q[69]_reg``
   ``timing-gct_match_arb_t11`` | 630.5 | ``weight_q[42]_reg`` | ``upto_q[106]_reg``
   ``timing-gct_monitor`` | 787.5 | Input ``lnk_err_i[5]`` | ``u_counters.link_q[87]_reg``
   ``timing-gct_format`` | 869.0 | Input ``win_emit_i[38]`` | ``u_emit.q_count_q[1]_reg``
   ``timing-gct_admit_lane`` | 889.4 | Input ``fill_slot_i[3]`` | ``fit_wr_o[11]_reg``
   ``timing-gct_dupr`` | 1,053.7 | ``u_admit.g_region[0].u_lane.a_first_q_reg`` | ``u_admit.g_region[5].u_lane.slot_q[2739]_reg``
   ``timing-gct_stubmem`` | 1,287.4 | Register file of the match copy of bank 0 | Output ``match_stream_o[0]``

Every run meets 450 MHz at the slow corner before placement, with no failing
endpoint. The input paths are charged with an input delay of 30 % of the cycle
(666.6 ps), and the table write bus and the candidate writes come from registers
of the neighbouring unit. At commit ``a16f740`` the control unit missed by 3.1 ps
on its APB response from ``paddr_i`` to ``pslverr_o``, which was combinational and
charged with both port delays. Since commit ``8c698bd`` the response takes the
address decode registered in the cycle before, which is that of the same access
because the address is stable from the setup phase, and no path runs from an
input to ``pslverr_o``. The control unit's row and worst path are those of
commit ``8c698bd``.

The paths from a register file read are written to ``macro_paths.txt`` of each
run. The read of the fit reciprocal register file of the Kalman lane reaches its
first register, through the read multiplexer and the Newton product, with
600.1 ps, and the read-back RAM of the control unit reaches
``prdata_o`` with 1,079.1 ps. The worst path of the seeding unit is the gap
reciprocal read of an engine into its multiplier.

The admission lane at eleven seed types also meets 450 MHz, with 808.1 ps on the
fill slot into the fit input register. Its run keeps the prompt candidate record,
because ``PARAMS`` sets no type parameter of the synthesis front end. The lane of the
displaced build stores the ``d0`` of a ``cand5_t`` candidate and never reads it.

``make -C syn macros`` elaborates the prompt build with every hierarchy kept and
counts the register file macros by shape. On commit ``a16f740`` it gives 1,564
macros.

.. list-table:: Register file macros of the prompt build
   :header-rows: 1

   * - Macro
     - Count
     - Contents
   * - ``fakeregfile_32x46``
     - 1,024
     - The 512 stub memory banks, two per bank
   * - ``fakeregfile_64x64``
     - 506
     - The candidate buffers and one gap reciprocal table per seeding engine
   * - ``fakeregfile_128x64``
     - 32
     - The fit reciprocal tables of the Kalman lanes
   * - ``fakeram7_2048x39``
     - 2
     - The control unit's read-back copy of the tables

The 64 seed buffers are flops. One buffer holds two pages of 16 seeds of 82 bits
in four banks and is read by both grants of a cycle, four seeds each, so as 1R1W
register files it would need eight read ports of 82 bits. Every port would be two
``fakeregfile_32x46`` side by side, of which 8 of the 32 words are used, because
the engines of a region write in the same cycles and cannot share a write port.
The flops are those of engine 0 (``g_region[0].g_type[0].buffer_q``) in the
netlist of ``make -C syn timing-gct_seed`` on commit ``a16f740``, and the areas are
Liberty areas.

.. csv-table:: One seed buffer, flops against register files
   :header-rows: 1
   :delim: |

   Build | Instances | Area (µm²)
   Flops as synthesized (``DFFHQx4``) | 2,624 | 956.4
   Flops at the smallest size (``DFFHQNx1``) | 2,624 | 765.2
   ``fakeregfile_32x46``, two a port | 16 | 1,318.6
   ``fakeregfile_64x64``, two a port | 16 | 3,669.2
   ``fakeregfile_32x46`` with the placement halo of 2 µm on each side | 16 | 3,354.6

The flops take 956.4 µm² against 1,318.6 µm² for the smallest register files.
The comparison leaves out the write select in front of every flop and the read
multiplexers of the banks, which the register files would replace, and the engine
selection and address logic, which both need. For the 64 engines the register
files would add 1,024 macros, as many as the stub memories have.

Full design
-----------

``make synth`` synthesizes the prompt build at full size, one distinct module at a
time (``syn/synth_top.sh``). With ``--keep-hierarchy``, read_slang elaborates one
module for every instance and names it after the instance path, whether or not the
instances differ. ``syn/distinct.py`` merges the modules whose bodies are the same
once the automatic names are numbered in order of use and every submodule is named
by its class, and ``build/synth/modules.tsv`` lists each class with its instance
count and first instance. Elements of a generate array stay apart only where a
parameter changes the body, so the seeding engines and their tracklet pipelines
form one class for each ``SeedType``, while the router memories, stub memory
cells and banks, match lanes, match engines, admission lanes and Kalman lanes are
one class each. The register file and RAM macros are classes that are not
mapped. Every seeding engine has its own seed buffer array, which Yosys infers and
maps. The class count of the eight-type build was not measured at this release.

Each class is mapped alone by the steps of the unit runs, with its submodules as
black boxes. Multiplying each class by its instances gives the whole design and
its units. Each class is then timed in OpenROAD at the slow corner with its
submodules replaced by the timing models that their own runs wrote
(``write_timing_model``), and writes its own model in turn, so the classes are
timed level by level from the leaves. The top level is linked from the models of
the ten units and the reset synchronizer. A model carries the setup times of its
inputs, its clock-to-output delays and its combinational arcs. OpenROAD needs a
LEF macro to link an instance, so ``syn/lef_stub.py`` writes one with the model's
pins, in a file named after the module because OpenROAD drops a second LEF library
of the same name. Every run buffers its fanout with ``repair_design`` and is timed
against the port delays of ``syn/constraints.sdc``. Below a unit these delays
stand for a neighbour that may not be registered, so the run of the module above
decides.

Input delays are set only on the input ports that reach a timing arc, and the
timed inputs are spread over virtual clocks of the waveform of ``clk``, 256 ports
to a clock. OpenSTA makes a tag for every input delay and leaves the delay out of
the tag's hash, so the tags of one clock share a hash bucket and each arrival
search takes time quadratic in their number. Most constant bank inputs drive
nothing, or only a model pin without an arc where the submodule leaves the field
unused, and such a port starts no path. The clocks are ideal, so the reference pin
of the constraints would add no latency and is left out. The list of inputs is
made before the constraints are read, because ``repair_design`` crashed (signal
11) after ``unset_input_delay``.

.. list-table:: Checks of the timing method, two-type build
   :header-rows: 1

   * - Check
     - Result
   * - Router with all 32,596 constant bank inputs delayed
     - Not ended after 31 minutes, 74 % of the time in ``Tag::cmp`` and ``ClkInfo::cmp``. Of the router's 34,213 inputs, 1,344 reach an arc and are timed
   * - ``gct_dupr`` with all 38,341 inputs delayed against its 4,643 live inputs
     - Same worst, input, output and register slacks, in 15 min 9 s instead of 1 min 43 s
   * - ``gct_dup_row`` with one virtual clock against 40
     - Same figures, in 2 min 8 s and 34 s
   * - ``gct_link_lane`` with the model of its buffer against the buffer's netlist
     - Same worst slack (138.1 ps)
   * - ``gct_match_engine`` with the netlists of its 16 lanes against their models
     - Same worst, input and output slacks (814.7, 814.7 and 977.8 ps), and 1,269.2 ps between registers where the models give 1,278.2 ps

A run sees the register-to-register paths below it only through the models. Each
run therefore also reports its slack between registers, with both port delays made
harmless, and the slack of a unit is the lower of its own worst slack and the slack
between registers of every class below it.

``make synth`` was not run at this release, and no run at eight seed types has
mapped every class, so there is no synthesis figure of the whole eight-type design
(section "Known issues"). Every unit is timed on its own instead (section
"Synthesis and timing").

The only complete run of ``make synth`` is of the two-type build, on the RTL of
commit ``0dd9ec6`` with ``PARALLEL=2``: 71 classes, mapping 1,231 s summed over
the classes with at most 3,252 MB, timing 2,151 s summed with at most 2,696 MB
(``gct_seed``). It passes, and every class was timed.

.. csv-table:: Whole design before buffering, two-type build, commit ``0dd9ec6`` (``make synth``)
   :header-rows: 1
   :delim: |

   Cells | Flops | Register files | Area (µm²)
   12,530,267 | 1,647,131 | 530 | 1,719,062

.. csv-table:: Timing by class, two-type build, commit ``0dd9ec6`` (``make synth``)
   :header-rows: 1
   :delim: |

   Unit | Worst slack of the unit's run (ps) | Worst slack with the classes below (ps) | Timing run of the unit
   Link unpacker (``gct_unpack``) | 619.0 | 619.0 | 8 s, 355 MB
   Stub router (``gct_router``) | 1,025.4 | 1,025.4 | 2 min 21 s, 619 MB
   Stub memories (``gct_stubmem``) | 1,112.8 | 1,112.8 | 1 min 8 s, 593 MB
   Seeding (``gct_seed``) | 489.9 | 489.9 | 4 min 21 s, 2,696 MB
   Projection and match (``gct_match``) | 750.7 | 652.2 | 2 min 19 s, 646 MB
   Admission and duplicate removal (``gct_dupr``) | 1,188.8 | 1,188.8 | 1 min 46 s, 540 MB
   Kalman fitter (``gct_kf``) | 1,156.1 | 465.4 | 1 min 54 s, 928 MB
   Output formatter (``gct_format``) | 864.3 | 864.3 | 1 min 4 s, 385 MB
   Control and constants (``gct_ctrl``) | 155.9 | 155.9 | 10 s, 548 MB
   Monitor and readout (``gct_monitor``) | 773.3 | 773.3 | 2 s, 238 MB
   Whole design (``gct_top``) | 155.9 | 155.9 | 27 s, 1,415 MB

In that run no unit run and no run of the top level has a failing endpoint. The
worst figure of the whole design is the APB response of the top level, from
``paddr_i`` through the control unit to ``pslverr_o``, which is combinational by
design and is charged with both port delays of the constraints. Between registers
the top level has 615.8 ps, and no class has less than 465.4 ps
(``gct_kf_predict``). The worst figures below the units are those of modules whose
inputs are not registered, where the port delays are pessimistic.
``gct_kf_predict`` has -39.3 ps (5 endpoints) and ``gct_kf_update`` the same path
(2 endpoints), on an input that passes through 1.5 ns of logic before its first
register. In the Kalman lane that input comes from a register and the path has
526.1 ps. ``gct_link_lane`` has 94.3 ps, ``gct_kf_commit`` 130.1 ps and
``gct_match_proj`` 174.9 ps. The cross-check from the units' port figures bounds
every path between units at 175.7 ps or more.

``make synth`` fails when a class is not mapped or not timed, when a report is
missing or a figure cannot be read, and when a unit output is not registered.
``build/synth/modules.txt`` gives one row a class (instances, cells of the
subtree, own cells, flops, macros and area, worst slack, total negative slack and
failing endpoints, the slack of input-to-register, register-to-output,
input-to-output and register-to-register paths, the worst slack with the classes
below, and the peak memory and time of mapping and timing). ``units.txt``,
``stat.txt``, ``top_timing.txt`` and ``boundary.txt`` give the units, the totals
and the checks. ``REUSE=1`` keeps the elaboration and the netlists, models and
JSON files of an earlier run.

Registered unit outputs
-----------------------

Every unit boundary must carry registered signals only (architecture manual,
section "Unit interfaces"), so a path between units runs from a register to a
register over wires. ``syn/boundary_unit.sh`` checks every output bit of a unit
with OpenSTA on the unit's own netlist, mapped as for the timing runs. Every
output bit is classed by the paths that reach it: from a data input, launched on
``clk`` by a flop or a register file, or by none, for a constant. Preset and clear
arcs are left out, so the asynchronous reset reaches no output. A bit reached from
a data input, or from no register on ``clk``, fails the check. The APB response of
the control unit (``prdata_o``, ``pready_o``, ``pslverr_o``) is the one exception
that the architecture manual names, and the check counts it apart.

``make -C syn boundary`` checks the ten units, the router, stub memory, seeding,
match and fitter units with two of each copied part (four links for the router),
and fails when a netlist or a figure is missing or any unit output is not
registered. The copies are instances of one module, so the copies left out have
the outputs of those built, but an output whose logic depends on the size itself
is seen at the built size only. ``make synth`` runs the same check on the
full-size netlist of every unit.

``make -C syn boundary`` was not run on the eight-type build for lack of machine
time, and no ``make synth`` run at eight seed types reached its own check, so no
figure of the OpenSTA check is recorded. The only recorded check of the unit
outputs is that of ``make synth`` on the two-type build at commit ``0dd9ec6``,
made by an earlier structural checker, and it passed.

Netlist checks
==============

Every netlist check below is of the two-type build, and none was run at eight
seed types.

Netlist simulation
------------------

``make gate-test GATE_UNIT=<unit>`` runs one top-level test (``GATE_TEST``,
``smoke`` by default) with the netlist of ``make synth`` in place of the RTL of the
unit and every module below it. ``dv/gate/gate_netlist.sh`` reads the unit's
netlists, replaces every cell by the logic of its Liberty function and writes the
result as assignments, which Verilator builds with less memory than cell
instances. It breaks port connections longer than the 40,000 tokens a line that
Verilator reads. ``dv/gate/gate_wrap.py`` puts a module with the unit's RTL ports
around it, so the rest of the RTL connects to it unchanged, and assigns
two-dimensional ports element by element, because the C++ compiler rejects their
stream. ``dv/gate/fakeregfile.v`` models the register file macros, because the
models in the PDK have other pins. The bench, model and flags are those of ``make
tb-smoke``. With ``GATE_UNIT=gct_top`` the whole design is the netlist. The
target is not part of ``make ci``.

.. list-table:: ``make gate-test GATE_UNIT=<unit>``, seed 1, ``JOBS=2`` on a shared machine, netlists of ``make synth`` on commit ``01a37bc``
   :header-rows: 1

   * - Netlist in place of the RTL
     - Cells
     - Build time
     - Build memory
     - Run time
     - Result
   * - Output formatter (``gct_format``)
     - 236,648
     - 16 min 42 s
     - 2,820 MB
     - 110 s
     - Pass, equal to the model word for word
   * - Link unpacker (``gct_unpack``)
     - 112,684
     - 15 min 22 s
     - 2,142 MB
     - 49 s
     - Pass, equal to the model word for word
   * - Monitor and readout (``gct_monitor``)
     - 102,272
     - Not measured
     - Not measured
     - 11 s
     - Pass, equal to the model word for word. The build ran in two parts, so its time and memory were not measured
   * - Admission and duplicate removal (``gct_dupr``)
     - 176,324
     - 15 min 14 s
     - 2,430 MB
     - None
     - Not built, Verilator was stopped by the machine running out of memory
   * - Control and constants (``gct_ctrl``)
     - 214,664
     - 49 s
     - 1,859 MB
     - None
     - Not built. The first build failed on a port connection longer than Verilator reads, and the rebuild with the lines broken was stopped by the machine running out of memory

The whole design was not built. Between the formatter and unpacker builds the
memory grows by about 5 kB a cell, so its 12.4 million cells would need some 60 GB,
and ``--hierarchical`` builds, which would compile each class once, were not
tried. The router, stub memory, seeding, match and fitter units are each larger
than 900,000 cells and were not built either.

Reset from X
------------

``make -C syn reset-x UNIT=<unit>`` starts a netlist from X in Icarus with the
PDK's cell models. The bench of ``syn/reset_x.py`` holds reset for four cycles and
then requires the listed control outputs to be known in each of 64 cycles. Inputs
that carry a valid, start or request bit, the configuration inputs and the APB
address are held low, and the ready inputs high. Every other input is left open
and reads as X. The configuration is held because the control unit resets it in
the block, and the APB address because ``pready_o`` depends on it through the
counter window. ``SOURCE=synth`` takes the unit's netlist from ``make synth``, and
without it the routed netlist of the unit's layout is read (``RESET_X_NETLIST``
names another). The lists of each unit are in ``syn/Makefile``.

Netlists marked synthesized are the full-size netlists of a ``make synth`` run on
the RTL of commit ``01a37bc``, and the routed ones those of the unit layouts
(section "Layout").

.. list-table::
   :header-rows: 1

   * - Netlist
     - Outputs checked
     - Result
     - Make target
   * - Control (``gct_ctrl``), synthesized
     - ``pready_o``, ``pslverr_o``, ``irq_o``, monitor request valid, ``link_enable_o``, ``win_o``
     - Pass
     - ``make -C syn reset-x UNIT=gct_ctrl SOURCE=synth``
   * - Link unpacker (``gct_unpack``), synthesized
     - ``vote_o``, ``rpt_valid_o``, ``replay_valid_o``
     - Pass
     - ``make -C syn reset-x UNIT=gct_unpack SOURCE=synth``
   * - Admission and duplicate removal (``gct_dupr``), synthesized
     - ``keep_valid_o``, ``adm_rpt_valid_o``, ``dup_rpt_valid_o``
     - Pass
     - ``make -C syn reset-x UNIT=gct_dupr SOURCE=synth``
   * - Monitor and readout (``gct_monitor``), synthesized
     - Register response ready and error, ``irq_o``, ``ro_tvalid_o``, ``ro_tlast_o``
     - Pass
     - ``make -C syn reset-x UNIT=gct_monitor SOURCE=synth``
   * - Output formatter (``gct_format``), synthesized alone by ``make -C syn timing-gct_format``, whose timing was stopped before it ended
     - ``trk_tvalid_o``, ``trk_tlast_o``, ``rpt_valid_o``
     - Pass
     - ``make -C syn reset-x UNIT=gct_format RESET_X_NETLIST=../build/timing/gct_format/netlist.v``
   * - Link unpacker, routed, ``NumLinks`` 2
     - As above
     - Pass
     - ``make -C syn reset-x UNIT=gct_unpack``
   * - Stub router, routed, ``NumLinks`` 2, ``NumRegions`` 1
     - ``mem_cnt_valid_o``, ``rpt_valid_o``
     - Pass
     - ``make -C syn reset-x UNIT=gct_router``
   * - Sequencer of the control unit (``gct_seq``), routed
     - ``aligned_o``, ``slot_start_o``, ``event_start_o``, ``align_lost_o``, ``win_o``
     - Pass
     - ``make -C syn reset-x UNIT=gct_seq``
   * - Tracklet pipeline (``gct_seed_calc``), routed, every data input left open
     - ``valid_o`` low and known for 16 cycles
     - Pass
     - ``make -C syn reset-x``

``trk_tlast_o`` is driven low by ``gct_format_emit`` unless ``trk_tvalid_o`` is
high, because the stream buffer behind it is not reset. The formatter netlist of
the ``make synth`` run at commit ``01a37bc`` predates this gating and fails the
check with ``trk_tlast_o`` unknown in every cycle (``make -C syn reset-x
UNIT=gct_format SOURCE=synth``). The check has not been run on a later ``make
synth`` netlist. ``unit-format`` (seeds 1 and 2),
``unit-format_n1``, ``unit-format_n2`` and ``unit-format_n8`` pass with the gating.

The whole design, the stub memories, the seeding unit, the match unit and the
fitter were not run. Icarus took 2,788 MB for the 214,664 cells of the control
unit, and each of these is larger than 900,000 cells. Reset of the whole block
from X is therefore checked only unit by unit. The routed netlist of
``gct_seed_calc`` has not been run against a unit test, because the tracklet
pipeline has no test of its own.

Mutants
=======

The mutant table ``dv/mutants/mutants.tsv`` holds 93 one-line faults. Each row
gives the unit, the kind (control or data), the file and line, the old line, the
new line and the unit test that is expected to catch it. The rows are drawn by
``dv/mutants/draw.py`` with ``shuf`` from a fixed random source, split between
control logic and data paths. With ``--since`` a draw takes only the lines that
``git diff`` shows as changed since the given commit, for example:

.. code-block:: text

   dv/mutants/draw.py --seed 4 --since a6e3bfd --control 1 --data 1 format format \
     rtl/gct_format_emit.sv rtl/gct_format_load.sv

Rows M60 to M78 were drawn over the lines that the eight-type change touched in
seeding, match, the candidate buffer, the arbiter, duplicate removal, the constant
bank and the stub memory, and rows M79 to M85 over the changed lines of admission
and the monitor. Rows M86 to M89 cover the triplet seeding engine
(``gct_seed_triplet``, ``gct_seed_triplet_calc``) and run on ``seed_triplet``, and
rows M90 to M93 cover the five-parameter Kalman lane (``gct_kf_residual5``,
``gct_kf_cols5``, ``gct_kf_slope``) and run on ``kf5``. A row follows its line when
edits above it move it, and no row is redrawn or has its fault rewritten. Where a
change rewrote the line of a row, the row keeps its fault on the line that took over
the job. M46 moved in this way onto the registered last flag of the track stream
(``out_last_q`` in ``gct_format_emit``) when the unit outputs were registered, and
M38 from the default pick of each bank to the default pick of each region when the
candidate buffer came to write one queued row per region. The five-parameter lane
moved the lines of M20, M22, M47 and M49 and rewrote those of M23 and M48, where the
loop bound ``NumPar`` of the gain rows became the parameter ``Entries`` and the
shift ``GainFrac`` of the state correction became ``KFrac``. The six rows follow
their lines with the same faults. The rows of the
register file branch (M77 in ``gct_ram_1r1w`` and M78 in ``gct_stubmem_cell``) run
on ``stubmem_macro``, the only bench that builds that branch, and M75 runs on
``ctrl_apb``, whose weight edges reach a weight share of exactly four.

Seven rows were dropped from the table when the eight-type change rewrote their
lines, although the logic that they mutate stayed in the design. They are back at
the end of the table with their old ids and faults, each on the line that took
over the job of its old one:

.. list-table::
   :header-rows: 1

   * - Row
     - Fault
     - Line now
   * - M24
     - truncation count of a seed type decremented instead of incremented
     - ``gct_admit_lane.sv`` 355, which adds the fit truncations of a row
   * - M25
     - truncation count taken for every seed type but the row's own
     - ``gct_admit_lane.sv`` 354, the same line and fault as M82
   * - M26
     - compare loop over the stored tracks runs one past the last
     - ``gct_dup_row.sv`` 91
   * - M27
     - valid bits of the stored tracks set at reset
     - ``gct_dup_row.sv`` 66, since the valid bits moved from ``gct_dup`` into the row
   * - M36
     - layers of the pass type looked up for every other type
     - ``gct_match_engine.sv`` 358, where the lookup now reads the pass register
   * - M45
     - read valid taken when the request is valid or in range instead of both
     - ``gct_cand_buf.sv`` 352, which now builds the four read-seed bits of a row, the same line and fault as M67
   * - M56
     - last read of the read counter compared one past the end
     - ``gct_admit.sv`` 103, where the counter now counts rows

The mutants are deliberate test bugs, applied by ``make mutants`` to a copy of the
tree and never to the product. Each test that the rows name must first pass
without a mutant on seeds 1 and 2. In ``make ci`` the unit runs of the test step
stand for this base run, and ``make mutants`` alone builds and runs the tests
itself. A row whose test fails there is reported as ``NOBASE`` and counts as
failed, because that test cannot kill anything. Each mutant is then built once and
run on seeds 1 and 2, and it is killed when its test fails on either seed, its
assertions or its cycle watchdog included. The second seed is not run once the
first has killed the mutant. The benches of the table are compiled as split files
under ccache, whose cache the copies share with the main build, so a mutant
recompiles only the files that its change touches. A row's copy is deleted once
the row has its status, and only the status, the logs and the CPU times are kept.
Each row line gives the CPU time of the row, and the line ``mutant cpu:`` gives the
totals of the builds, the runs and the eqy proofs. The line ``mutant rows:`` gives
the number of rows run and how many of them were killed, proved equivalent,
waived, known survivors, failed or skipped, ahead of the total line. ``make ci``
runs the whole table and prints both lines in its mutant step. A mutant's run may
use ten times the wall time of its longest base run and one minute more of CPU
time, at most 600 s, with a wall-clock limit of one hour behind it. The limit is on
CPU time because on a loaded machine a bench took ten times its CPU time in wall
time. A build error or a time-out is not a kill, and counts as a failed row.

A survivor must be proved equivalent by eqy, or waived by a written argument in
``dv/mutants/waived.txt`` (at most two rows), or listed as a known issue in
``dv/mutants/known_survivors.txt`` with what was tried. ``MUTANT_UNITS`` names a
file of units and ``MUTANT_IDS`` a list of rows, to run part of the table. Rows
left out are printed as ``SKIPPED`` with a count, and the total line covers only
the rows that ran. The run prints its elapsed, user and system time on a line that
starts with ``mutant run:``.

Some lines changed since a unit's last draw have no row. Those of
``gct_match.sv`` only connect the candidate buffer and those of ``gct_router.sv``
declare a parameter. The registered drop interrupt of ``gct_monitor.sv`` has no
row either, because both monitor rows of its draw fell in ``gct_readout.sv``. The
table copy module has no row of its own. Its registers are meant to be proved
equal to the registers that they replace (section "Table copy proofs").

Equivalence proofs
------------------

A survivor with a file ``dv/mutants/eqy/<id>.eqy`` is proved in the same run. The
unmutated RTL of its copy is read as gold and the mutated RTL as gate, and the row
counts as equivalent only when eqy ends with PASS. An eqy failure, an error or the
30-minute time-out is a failed row. Each proof covers the registers written by the
changed statement or, where the reset value changes, the registers and outputs that
read the changed register. The rest of the module is the same text on both sides,
so these decide the equivalence of the whole module. The logic outside their input
cone is deleted before partitioning, and the units below the mutated module are
black boxes. Some unchanged registers that feed the cone are cut to free inputs to
keep each proof within a few minutes, which can only add behaviour, and no cut
register is written by the changed line.

A reset-value mutant is proved from reset. Its proof either keeps the changed
register out of the match points and amends the gold control logic that it
depends on into its partition, so that abc pdr finds the invariant that holds
from reset, or reads the module through a wrapper that asserts reset in the first
cycle of every trace (``gct_match_engine_built``, ``gct_match_array_written``,
``gct_cand_buf_taken``, ``gct_stubmem_bank``). A wrapper also masks the outputs as
their readers do. ``gct_router_mem_stored`` zeroes the write words whose enable is
low, ``gct_match_array_written`` and ``gct_match_engine_built`` mask the fields by
their valid bits, ``gct_cand_buf_taken`` masks each region's read word by a copy
of its read request, and ``gct_ram_1r1w_ports`` stands in for the register files
of the candidate buffer with its write port zeroed while the enable is low.

``gct_match_engine_built`` loads the engine through a 3-bit seed type. This states
the arbiter's guarantee that only the built seed types 0 to 7 are granted, on which
M63 and M65 rest. The engine assertion ``load_known_type`` checks it in every run
of ``unit-match``, and the arbiter proof checks ``grant_known`` at two seed types.

Every proof uses the sby strategy of eqy, with k-induction or abc pdr. The sat
strategy must not be used, because with the installed Yosys its constraints on the
initial state of gate flip-flops cannot be met, and it passed a deliberately
non-equivalent ``gct_seq`` without checking it. Yosys takes a read past the end of
a memory as undefined, and a proof of one stub memory bank passed a gate whose
read row register resets to 1 before the bank was read from reset in its wrapper.
Each proof was therefore run by hand against a gate with a real change in its cone
(the negative control in the table), and eqy rejected every one. A proof that
passes such a change checks nothing and is not used. The proofs of M26, M27 and M71
listed the sat strategy ahead of the sby strategy, so some of their partitions
rested on it. The sat strategy was taken out of them, and the three pass on the
sby strategy alone and reject their negative controls again. The times are those
of eqy in the ``make mutants`` runs of section "Results", on a loaded machine.

.. csv-table::
   :header-rows: 1
   :delim: |

   Row | Module and cone | Engine | Negative control rejected | Time (s)
   M01 | ``gct_link_lane``, stage 2 flags from reset, stage 1 cut | abc pdr | stage 2 valid and last also set at reset | 30
   M05 | ``gct_router_mem`` through ``gct_router_mem_stored``, write words | abc pdr | enable reset to ones; a pick bit flipped every cycle | 162
   M10 | ``gct_seed``, seed counts of both pages, engines black boxes | abc pdr | page 0 counts not reset | 1,012
   M12 | ``gct_seq``, alignment loss output, slot timing amended | abc pdr | a real change in the same cone | 34
   M15 | ``gct_monitor_totals``, outputs of the ten sum trees | k-induction | a real change in the same cone | 17
   M16 | ``gct_monitor_totals``, the twelve totals rings | abc pdr | a real change in the same cone | 191
   M18 | ``gct_match`` at one region and one engine, registers of the event constants, table copy outputs cut | k-induction | ``win_phi_q`` loaded with the table value inverted | 44
   M21 | ``gct_kf_recip``, registers of the Newton step | k-induction | a real change in the same cone | 24
   M22 | ``gct_kf_lane``, registers loaded from the ring entry, table copy outputs cut | k-induction | ``var_phi_q`` loaded with the table value inverted | 117
   M23 | ``gct_kf_gain``, gain and w registers | k-induction | a real change in the same cone | 40
   M26 | ``gct_dup_row`` at full size, compare results | abc pdr | loop one slot short | 79
   M27 | ``gct_dup`` at one region, from reset | abc pdr | every load sets the valid bit | 476
   M31 | ``gct_match_arb``, truncation outputs, granted passes cut | k-induction | cast to ``SeedIdxW - PassBitW`` bits, one narrower than the mutant | 186
   M35 | ``gct_match_array`` through ``gct_match_array_written`` | abc pdr | write valid set at reset | 26
   M38 | ``gct_cand_buf`` at two regions with ``gct_ram_1r1w_ports``, queue and register file write ports, queued row data cut | k-induction, depth 1, bitwuzla | drain pick never takes slot 0 (the fault of M42) | 291
   M39 | ``gct_cand_buf`` through ``gct_cand_buf_taken``, one region a partition | k-induction, depth 2 | read word kept at its reset value (found at depth 4) | 454
   M49 | ``gct_kf_commit``, quadratic form register | k-induction | shift by one bit less | 10
   M61 | ``gct_seed``, read registers of the grant ports | k-induction | port 0 never loaded | 25
   M63 | ``gct_match_engine`` through ``gct_match_engine_built``, projection layers | abc pdr | type 7 left to the default; an unbuilt type after reset | 79
   M64 | ``gct_match_engine`` through ``gct_match_engine_built``, done layers from reset | abc pdr | done set at reset (abc pdr reported the failure and sby then ended with an error) | 82
   M65 | ``gct_match_engine`` through ``gct_match_engine_built``, outer layer | abc pdr | type 7 left to the default | 65
   M69 | ``gct_match_arb``, grant count outputs, granted pass registers cut | k-induction | the tree leaves out the last region | 43
   M71 | ``gct_dup_row``, removed flags from reset | k-induction | removed flags also set at reset | 46
   M76 | ``gct_const_regs``, shares and weight check in one partition | k-induction | one added to a share | 15
   M77 | one stub memory bank copy through ``gct_stubmem_bank``, from reset | k-induction | read row register reset to 1 | 23
   M91 | ``gct_kf_cols5``, column registers, product registers cut | k-induction | loop one parameter short; a column product shifted one bit further | 10
   M92 | ``gct_kf_slope``, every register and the slope output, fit reciprocal table a black box | k-induction | zero flag of r inverted | 33

M49 turns the arithmetic shift of the quadratic form into a logical one. The sum
is taken one bit wider than its products and cut to the width of the register
after the shift, which drops exactly the top bits in which the two shifts differ.
M69 lets the sum tree of the per-type grant counts add the region one past the
last wherever ``r + 2^l`` equals the region count, which with eight regions no step
of the tree reaches.

M91 adds a pass of the column loop of ``gct_kf_cols5`` past the last parameter,
whose writes SystemVerilog ignores. Its proof reads the module with
``--no-implicit-memories``, because Yosys otherwise keeps the unpacked column
registers as memories, which the proof script then deletes. Read that way, the
proof passed its first negative control and checked nothing. M92 sets the
first-stage valid bit of ``gct_kf_slope`` at reset. Only the assertion
``radius_normalized`` reads that bit, and it did not fire on either seed, so the
proof keeps the bit out of the match points and compares the slope output and every
other register of the module.

M39's proof holds by induction at depth 2, and its negative control needs four
cycles to show, so at depth 2 eqy reports that control as unknown, which is a
failed proof. A copy of the file at depth 4 rejects it with a counterexample.

Results
-------

The whole table runs in every run of ``make ci``. At commit ``f98b53c`` it ended
with 66 rows killed and 27 proved equivalent by eqy, none waived and no survivor
(``.ci/run`` on eight cores, 617 s). At commits ``e59504f`` and ``95a49e3`` the
proof of M18 could not read its sources, because the match array and the
candidate buffer had taken type parameters, which slang cannot black-box. Its
proof file now builds them with one region and one engine, and proves M18 in 44 s
(``MUTANT_IDS=M18 make mutants``), rejecting its negative control.

In the CI run on a fresh clone of commit ``ee27f7c`` (eight cores, 1,381 s), 65
rows were killed and 28 proved equivalent. The rows of the router, the seeding
engine and the admission lane follow the lines that do their jobs after the
edge-band rules, with the same faults. Eight rows of the arbiter and the
constants check follow the lines that took over their jobs when the grants were
divided between the regions (M13, M17, M31, M68, M69, M74, M75 and M76), with the
same fault. M17 now changes only the wait counter of the assertion
``granted_within_round``, which the product leaves out, so no test can see it. Its
proof reads both copies without the checker and compares every output of the
arbiter, and it rejected a negative control that adds 2 in place of 1 to a
granted pass count.

Before that run the table ran with ``make mutants`` in three parts on the shared eight-core
machine under a load of about 24, each part four rows at a time (``PARALLEL=4``)
in a build folder of its own and with its own base runs. The first part was started
on the whole table at commit ``dac1193``. It reported the six Kalman rows M20, M22, M23,
M47, M48 and M49 as ``GONE``, because the five-parameter lane had moved or
rewritten their lines, and it was stopped once its 24 other proofs had ended. The
table then followed the six lines at commit ``cbac9d3``, which differs from
``dac1193`` only in those six rows, and the six rows and the 63 other rows without
a proof file ran there. Over the 93 rows, 66 were killed, every one on seed 1, and
27 were proved equivalent by eqy. No row is waived, and no survivor is left.

.. csv-table::
   :header-rows: 1
   :delim: |

   Command | Commit | Rows | Result | Time (s) | CPU (s)
   ``PARALLEL=4 make mutants``, stopped after its proofs | ``dac1193`` | 24 with a proof file | 24 proved equivalent | 3,170 | 2,391
   ``PARALLEL=4 MUTANT_IDS="M20 M22 M23 M47 M48 M49" make mutants`` | ``cbac9d3`` | 6 | 3 killed, 3 proved equivalent | 246 | 89
   ``PARALLEL=4 MUTANT_IDS="<the 63 other rows>" make mutants`` | ``cbac9d3`` | 63 without a proof file | 63 killed | 1,014 | 1,024

The CPU time of the first part counts its base runs and its 24 proved rows, and
leaves out the rows without a proof file that it had started when it was stopped.
The rows that their benches killed are listed below with the rows of the
eight-type change, of the candidate buffer rebuild and of the displaced build. The
killed rows M01 to M37 that are not listed are killed by the bench that the table
names.

M38 sets the default pick of a region in ``gct_cand_buf``. That pick is read only
while the region has no queued row, and then the region drains no slot and its
register file write enable is low, so no test can see it. Its proof takes the
buffer at two regions (``-G NumRegions=2``), because every region is built by the
same loop and the queue that the regions share keeps its 16 rows at that size. An
earlier attempt at eight regions, which kept the pick, enable, address, row and
page of each region out of the match points, did not end within 900 s, because
partitioning took about seven minutes. The proof that passes keeps every register
in the match points and leaves out only the nets between the queue state and the
register file write ports, cuts the queued row data to free inputs and deletes the
read path, so it has 32 partitions at two regions. The same file without the two
``-G NumRegions=2`` overrides was run by hand on the RTL of commit ``dac1193`` and
passed at eight regions in 1,043 s on the loaded machine (328 s of user time),
which fits the time limit of a row but would add most of that time to ``make ci``.

.. list-table:: Rows of the displaced build
   :header-rows: 1

   * - Row
     - Change
     - Result
   * - M86
     - ``gct_seed_triplet``, a third-layer stub hits when the phi half or the z half of the triplet window holds, instead of both
     - Killed by ``unit-seed_triplet``
   * - M87
     - ``gct_seed_triplet_calc``, stage valid bits set at reset
     - Killed by ``unit-seed_triplet``
   * - M88
     - ``gct_seed_triplet``, every parameter saturated, in range or not
     - Killed by ``unit-seed_triplet``
   * - M89
     - ``gct_seed_triplet_calc``, line added to the third-layer phi instead of subtracted
     - Killed by ``unit-seed_triplet``
   * - M90
     - ``gct_kf_residual5``, low half product of the residual cast too narrow
     - Killed by ``unit-kf5``
   * - M91
     - ``gct_kf_cols5``, column loop runs one parameter past the last
     - Survived the test, proved equivalent by eqy
   * - M92
     - ``gct_kf_slope``, first-stage valid bit set at reset
     - Survived the test, proved equivalent by eqy
   * - M93
     - ``gct_kf_slope``, Newton step takes the zero case for every nonzero ``t``
     - Killed by ``unit-kf5``

.. list-table:: Rows drawn over the eight-type change
   :header-rows: 1

   * - Row
     - Change
     - Result
   * - M60
     - ``gct_seed``, engine of a seed read takes the type index off instead of adding it
     - Killed by ``unit-seed``
   * - M61
     - ``gct_seed``, loop of the read registers runs one grant port past the last
     - Survived the test, proved equivalent by eqy
   * - M62
     - ``gct_match_engine``, a layer counts as matched when its projection is done, with or without a best stub
     - Killed by ``unit-match``
   * - M63
     - ``gct_match_engine``, projection layers of a type outside the built types set to all layers
     - Survived the test, proved equivalent by eqy
   * - M64
     - ``gct_match_engine``, projection done bits set at reset
     - Survived the test, proved equivalent by eqy
   * - M65
     - ``gct_match_engine``, outer layer of a type outside the built types set to all layers
     - Survived the test, proved equivalent by eqy
   * - M66
     - ``gct_cand_buf``, read word of a position that is not read set to ones
     - Killed by ``unit-cand_buf``
   * - M67
     - ``gct_cand_buf``, read seeds taken when the read is valid or in range instead of both
     - Killed by ``unit-cand_buf``
   * - M68
     - ``gct_match_arb``, per-type grant sum also taken for one type past the last
     - Killed by ``unit-arb`` (assertion ``grants_counted`` of the arbiter checker) through a simulator fault, equivalent in SystemVerilog
   * - M69
     - ``gct_match_arb``, sum tree of the grant counts adds the region one past the last where ``r + 2^l`` equals the region count
     - Survived the test, proved equivalent by eqy
   * - M70
     - ``gct_dup_row``, removed flag of a beaten stored track cleared instead of set
     - Killed by ``unit-dup``
   * - M71
     - ``gct_dup_row``, pair load register set at reset
     - Killed by ``unit-dup`` (assertion ``pair_slot_in_range``)
   * - M72
     - ``gct_dup_row``, every stored track removed on a pair load
     - Killed by ``unit-dup`` (assertion ``removed_is_valid``)
   * - M73
     - ``gct_dup_row``, a pair found whenever the new track is valid
     - Killed by ``unit-dup`` (assertion ``removed_is_valid``)
   * - M74
     - ``gct_const_regs``, a region cap sum equal to the track limit refused
     - Killed by ``unit-ctrl_swap``
   * - M75
     - ``gct_const_regs``, a weight share equal to the passes of a requester refused
     - Survived ``unit-ctrl_swap``, killed by ``unit-ctrl_apb``
   * - M76
     - ``gct_const_regs``, whole-round shares start at all ones
     - Survived the test, proved equivalent by eqy
   * - M77
     - ``gct_ram_1r1w``, read row register built for a memory of one register file row
     - Survived the test, proved equivalent by eqy
   * - M78
     - ``gct_stubmem_cell``, banks no longer forced onto register files
     - Killed by ``unit-stubmem_macro`` (check that every bank copy is on register files)
   * - M79
     - ``gct_admit_lane``, filled flags set by a window clear
     - Killed by ``unit-admit`` (assertion ``admit_into_free_slot``)
   * - M80
     - ``gct_admit_lane``, key loop of the incoming row runs one seed past the last
     - Killed by ``unit-admit`` through a simulator fault, equivalent in SystemVerilog
   * - M81
     - ``gct_admit_lane``, admitted seed stored in every slot but its own
     - Killed by ``unit-admit``
   * - M82
     - ``gct_admit_lane``, refusals of a row counted for every type but its own
     - Killed by ``unit-admit``
   * - M83
     - ``gct_monitor_counters``, read data of a write or an unknown address set to ones
     - Killed by ``unit-monitor``
   * - M84
     - ``gct_monitor_counters``, every read decoded as a grant counter read
     - Killed by ``unit-monitor``
   * - M85
     - ``gct_monitor_counters``, grant counters set to all ones at reset
     - Killed by ``unit-monitor``

M68 and M80 add a loop pass one index past the last, whose writes SystemVerilog
ignores, so both are equivalent in SystemVerilog. Their kills rest on Verilator
5.052, which in the generated C++ stores the write past the end of ``grants_q``
(M68) in entry 0 and clears bit 0 of ``in_guest`` for the write past its end
(M80). The table counts both as killed, as it does M41 below.

The rows M38 to M59 cover the candidate buffer as rebuilt before the eight-type
change, the formatter's last flag, the fitter's commit stage and the registered
unit outputs.

.. list-table::
   :header-rows: 1

   * - Row
     - Change
     - Result
   * - M38
     - ``gct_cand_buf``, pick of a region without a queued row set to the last slot
     - Survived the test, proved equivalent by eqy
   * - M39
     - ``gct_cand_buf``, read word set to ones at reset
     - Survived the test, proved equivalent by eqy
   * - M40
     - ``gct_cand_buf``, queue written when the two rows belong to different regions
     - Killed by ``unit-cand_buf``
   * - M41
     - ``gct_cand_buf``, search of the queued rows runs one slot past the last
     - Killed by ``unit-cand_buf`` (assertion ``no_write_to_read_page``) through a simulator fault, equivalent in SystemVerilog
   * - M42
     - ``gct_cand_buf``, drain pick never takes slot 0 while a higher slot is queued
     - Killed by ``unit-cand_buf`` (assertion ``no_write_to_read_page``)
   * - M43
     - ``gct_cand_buf``, page compare of the queued-read check inverted
     - Killed by ``unit-cand_buf`` (assertion ``no_read_of_queued_page``)
   * - M44
     - ``gct_cand_buf``, valid bits set at reset
     - Killed by ``unit-cand_buf``
   * - M46
     - ``gct_format_emit``, last flag driven while no word is valid
     - Killed by ``unit-format``
   * - M47
     - ``gct_kf_commit``, low half of a covariance column taken as negative
     - Not run, line gone (section "Results")
   * - M48
     - ``gct_kf_commit``, rounding constant of the state correction subtracted
     - Not run, line gone
   * - M49
     - ``gct_kf_commit``, logical shift of the quadratic form
     - Not run, line gone
   * - M50
     - ``gct_link_lane``, page 1 of the link buffer read below the buffer instead of above page 0
     - Killed by ``unit-unpack`` (assertion ``read_in_range`` of ``gct_ram_1r1w``)
   * - M51
     - ``gct_unpack``, replay read position stops after its first cycle
     - Killed by ``unit-unpack``
   * - M52
     - ``gct_ctrl``, monitor request kept valid after its response
     - Killed by ``unit-ctrl_apb`` (assertion ``mon_request_in_access``)
   * - M53
     - ``gct_ctrl``, interrupt status keeps only the bits being cleared
     - Killed by ``unit-ctrl_apb``
   * - M54
     - ``gct_readout``, output word taken from the buffer read when the read fills another queue entry
     - Killed by ``unit-monitor`` (assertion ``output_data``)
   * - M55
     - ``gct_readout``, queue count lowered by a pending read
     - Killed by ``unit-monitor`` (assertion ``queue_bounded``)
   * - M57
     - ``gct_dup``, the second read of the page starts after the first slot
     - Killed by ``unit-dup`` (assertion ``read_position``)
   * - M58
     - ``gct_format_emit``, hold of the header compared with all ones in the output check
     - Killed by ``unit-format`` (assertion ``output_valid``)
   * - M59
     - ``gct_format_load``, read request register reset to ones
     - Killed by ``unit-format`` (assertion ``read_position``)

Seven of the kills of M50 to M59 came from an assertion of the RTL. Built with
``GCT_ASSERT`` defined empty in their copy of ``rtl/gct_assert.svh`` and run on
seeds 1 and 2, the bench checks alone killed M50, M52, M54, M55 and M57 on seed 1
and M59 on both seeds. M59 sends a run of read requests of page 3 from reset,
without a window, which the formatter bench checks against the windows (section
"Unit tests"). M58 passes both seeds. It changes ``held``, which only the
assertion ``output_valid`` reads, so in the product the mutant is equivalent and
only that assertion can see it.

M41 reads ``used_q`` and writes ``region_slots`` one index past the last slot,
which in SystemVerilog changes nothing that is read. With that iteration guarded
by ``s < QueueRows`` the mutant passes both seeds, so its kill rests on the way
Verilator 5.052 handles an index past the end, the fault that ``make
repro-verilator_packed_index`` shows for writes.

Table copy proofs
=================

``make eqy-tables GOLD=<commit>`` proves every unit that holds table copies
equivalent to its RTL at a commit where each unit decoded the table write bus
into registers of its own. The RTL of that commit is read as gold and the current
RTL as gate. In the gate, the register of every ``gct_table_copy``
instance is renamed to the register that it replaces and the other wires of the
instance are hidden, so the registers match one to one and each proof covers their
reset values, the write decode and the bank read. Every proof uses the sby strategy
of eqy with abc pdr.

Except in the admission unit, the logic outside the input cone of the tables and of
the registers and nets that read them is deleted before partitioning. The rest of
each module is the same text on both sides. Proofs of the whole router and the
whole formatter did not get through the partition step of eqy, which was stopped
at about 8.5 GB of memory.

.. csv-table::
   :header-rows: 1
   :delim: |

   Unit | Cone proved | Black boxes
   ``gct_router`` | band tables, event setup registers | ``gct_router_mem``
   ``gct_admit`` | whole unit | ``gct_admit_lane``
   ``gct_format`` | cap and quality tables, caps as read, quality inputs of the load stage | none
   ``gct_match`` | tables, event constants, quotas and weights to the arbiter | arbiter, match array, candidate buffer
   ``gct_kf_lane`` | tables, ``cov_init`` as read, measurement variances | ``gct_kf_update``, RAMs
   ``gct_const_regs`` | check tables, shadow bank as read, table write bus register | read-back RAM
   ``gct_seed`` | seeding cuts of both banks, registered table writes | ``gct_seed_engine``

The control unit's masked write data are left out of the match points, so that its
check tables see them derived from the APB data as before.

The proofs were not run at this release. In this repository's history the table
write bus and the table copies arrive in the same commit, so no commit holds the
gold RTL that the proofs need (section "Known issues").

Formal proofs
=============

SymbiYosys proves the stub router and the match arbiter at small sizes. For each
unit a checker (``dv/formal/gct_router_check.sv``,
``dv/formal/gct_match_arb_check.sv``) keeps reference counts written from the
interface specification and states every property twice: as a clocked assertion
of a single expression, which is the only form Yosys proves, and as its
concurrent twin, which Verilator runs. The unit tests ``router``, ``arb``,
``arb_n2``, ``arb_sat``, ``arb_t11`` and ``arb_swap`` bind the checker and
``gct_formal_reset`` to the unit at their own sizes, so the twins run in every
simulation of those units.

Both proofs are by k-induction and hold for traces of any length. Induction needs
the counters that outlive the pipeline tied to the checker, so each formal top
(``gct_router_formal.sv``, ``gct_match_arb_formal.sv``) adds lemmas on internal
signals. The lemmas are proved together with the properties and are never
assumed.

The router proof follows one copy per event, picked freely by the solver by link,
arrival cycle and memory. The copy must be written at the address given by its
rank, primary copies first and then the lower and the upper edge band, with the
stored fields of the routing rules, or be refused. Per memory and event, the
written copies plus the port and budget truncation counts must equal the copies
the rules select, each count must match its closed form, and at most 4 copies of
each band may be stored. The covers ``band_refused`` and ``follow_band_refused``
reach a copy refused as budget truncation while the memory has room, and
``follow_lower_past_upper`` and ``follow_upper_past_lower`` reach a copy of one
band stored after the other band of its memory reached its limit. At two links
no memory receives more than two copies in a cycle, so the proof reaches no port
truncation, which ``unit-router`` covers. The addresses of an event must be
written once each, in order from 0. Writes and counts must carry the page of
their own event, and the counts must be out before the seeding window of the
event opens.

The arbiter proof checks that each grant carries the next pending pass of its
requester with the right seed mask, that grant ``g`` goes to engine
``g mod 16`` on port ``g mod 2``, and that no engine receives a second grant within
8 cycles. A requester with a pending pass must be granted within
``NumRegions * sum(weight)`` grants. At the report every pass must have been
granted, each truncation count must equal the seeds not granted, and the passes
reported per seed type, which the grant counters add, must equal the passes the
checker counted. The weights
are free at every start, so the bound is proved across weight changes. At 16
match engines no credit is carried, so the carry jobs build one match engine.
Its grant limit of 7 passes lets an event end with credit left, and the next
start may lower the weight below that credit. The cover ``credit_cut`` reaches a
credit at least 2 above the new weight.

.. csv-table::
   :header-rows: 1
   :delim: |

   Proof | Size | Depth | Result | Make target
   Router properties | 2 links, 1 region, memories L1 minus and L1 plus | Unbounded (induction length 8) | Pass (28 s) | ``make formal-router_prove``
   Router covers | As above | 86 cycles | Pass (271 s) | ``make formal-router_cover``
   Arbiter properties | 1 region, seed types 0 and 1 (2 requesters), 16 match engines | Unbounded (induction length 6) | Pass (13 s) | ``make formal`` (``arb_prove``)
   Arbiter covers | As above | 76 cycles | Pass (12 s) | ``make formal`` (``arb_cover``)
   Arbiter properties with carried credit | 1 region, seed types 0 and 1, 1 match engine | Unbounded (induction length 6) | Pass (17 s) | ``make formal`` (``arb_provecarry``)
   Arbiter covers with carried credit | As above | 100 cycles | Pass (70 s) | ``make formal`` (``arb_covercarry``)

The router results and times above were measured at commit ``f7626c1``, one job
at a time on a shared machine. The arbiter results and times are those of the
``make ci`` run at commit ``a16f740`` on two cores (section "Run of ``make ci``"). ``make formal`` runs the six jobs two at a
time and ends with the line ``N passed, M failed``. A job that fails, stays undecided, times out or does not
build counts as failed. The rules are in ``dv/formal/formal.mk``. The covers of
the formal tops are built only by the proofs, and the cover jobs must reach them.

The assumptions and their covers are listed in the interface specification,
section "Formal assumptions". Every assumption has a cover that shows its trigger
is reached, and the same covers run in simulation as concurrent properties. The
checkers state them with ``GCT_FORMAL_COVER``, and ``gct_formal_reset`` is bound
to ``gct_router`` and ``gct_match_arb`` beside the checkers. Its first-cycle reset
assumption is an immediate assumption in the proof and a concurrent one in
simulation. The coverage report counts their hits, and a cover that is not hit,
or not built, fails the report.

.. csv-table:: Assumption covers in simulation, coverage run of the two-type build, figures entered at commit ``2d99b50``
   :header-rows: 1
   :delim: |

   Cover | Checker | Unit tests | Hits
   ``reset_released`` | ``gct_formal_reset`` | ``router``, ``arb``, ``arb_n2``, ``arb_sat``, ``arb_swap``, ``arb_t11`` | 260,460
   ``start_back_to_back`` | ``gct_router_check`` | ``router`` | 34
   ``replay_last_cycle`` | ``gct_router_check`` | ``router`` | 17
   ``start_back_to_back`` | ``gct_match_arb_check`` | ``arb``, ``arb_n2``, ``arb_sat``, ``arb_swap``, ``arb_t11`` | 2,830
   ``weight_one`` | ``gct_match_arb_check`` | ``arb``, ``arb_n2``, ``arb_sat``, ``arb_swap``, ``arb_t11`` | 737

Some behaviour is outside these proofs:

* Two links never offer more than four copies to one memory in a cycle, so port
  truncation is zero in the router proof. ``unit-router`` covers it.
* A reduced router builds only the first memories of each region and drops copies
  to the others without a count. The routing of L2 to L6 is covered by
  ``unit-router`` only.
* With 16 match engines the arbiter proof never reaches its grant limit, so no
  credit is carried there. In the full build the constants check keeps one round
  within the 112 grants and no requester needs more than four passes, so a
  carried credit is at most 1 and the cut of the credit to the new weight never
  acts. It acts only in builds with fewer match engines, which is why
  ``arb_swap`` and the carry proof use them.
* The arbiter is proved at two requesters, while the prompt build has 64. A run
  with two regions (four requesters) did not finish its induction step in 15
  minutes, and a run with one region of eight seed types (eight requesters) did
  not finish its induction step either. Neither is part of ``make formal``. At 64
  requesters the bound and the grant counts are checked in simulation only, by
  the twins in ``arb``, ``arb_sat``, ``arb_n2`` and ``arb_swap``.

Coverage
========

Line and branch coverage come from instrumented builds of every unit and
top-level test. ``make coverage-run`` runs the whole test list two at a time with
``COVERAGE=1``, so every build adds ``--coverage-line --coverage-user`` and the
configuration file ``dv/coverage/coverage.vlt``, and every test writes its own
data file to ``build/coverage``, named after the make target of the test. It then
runs the report, which merges the files with ``verilator_coverage`` and checks
them against the targets. ``make coverage`` runs the report alone on the data
already present. ``make ci`` builds its tests without coverage, so the figures
come from ``make coverage-run`` only.

The figures use the coverage points as Verilator defines them. A line point stands
for one block of statements, and a branch point for one arm of an ``if``, of a
``case`` item or of a conditional operator, so line coverage counts blocks rather
than source lines. An ``if`` followed by ``else if`` gets line points for its arms
instead of branch points. Continuous assignments have no points, so a file that
only instantiates and connects units has none, and package functions have none
either. A point is identified by its source position and is hit when any instance
in any test reaches it. The configuration file turns line coverage off for
everything under ``dv/``, but the cover points of ``dv/formal`` are still counted.

Verilator 5.052 does not count the arm of an ``if`` that ends in a ``return``,
however often it runs, while the ``else`` arm of the same ``if`` is counted
correctly. ``dv/coverage/return_arm.sh`` builds the smallest case
(``dv/coverage/return_arm.sv``): a saturating function whose in-range arm returns
runs that arm 4 times and counts 0, and the same function written with one return
counts 4. The functions of ``rtl/`` that had such an arm (``sat_par`` in
``gct_seed_calc`` and ``gct_match_proj``, ``bump`` in ``gct_monitor_counters``)
therefore return once, at the end. None of these arms was unreached. The same
pattern in ``gct_kf_pkg`` and ``gct_pkg`` needs no change, because package
functions have no points.

Targets
-------

The targets are 90 % of the line points and 90 % of the branch points in every
file of ``rtl/`` and in total, and a hit on every cover point. The cover points
are those written in the RTL, the cover point of each corner test in
``dv/tb/tb_corner.svh``, and those of the formal checkers and of
``gct_formal_reset`` that the unit tests bind. A missed target fails the report
unless ``dv/coverage/known_misses.txt`` lists it with its reason. The report also
fails on a test without a data file, a line that cannot be parsed, a stale
exclusion, a file turned off in ``coverage.vlt`` without a whole-file exclusion, a
whole-file exclusion that ``coverage.vlt`` does not turn off and a failure of
``verilator_coverage``. ``make coverage-run`` fails when the report fails or when
a test fails in the instrumented build.

The report lists every file, every group of ``dv/coverage/groups.txt`` and every
cover point, and ends with a line ``N passed, M failed``. It leaves the annotated
sources in ``build/coverage/annotate`` and an lcov file in
``build/coverage/merged.info``.

Results
-------

Coverage was not measured at eight seed types. The figures below are of the
two-type build, measured by ``make coverage-run`` at commit ``695f61b`` from the
42 unit tests, the 35 top-level tests and the three quick measurements on seeds 1
and 2 of that commit, two at a time on an eight-core machine shared with other jobs.
The run took 947 s. Every run passed in the instrumented build except the two
runs of ``meas-efficiency``, which miss their target as a listed known issue and
still write their data. The report reads the data of seed 1 and passes with two
known misses.

.. csv-table::
   :header-rows: 1
   :delim: |

   Unit group | Line points hit | Branch points hit
   Link unpacker | 100 % (37 of 37) | 100 % (64 of 64)
   Stub router | 100 % (40 of 40) | 100 % (54 of 54)
   Stub memories | 100 % (6 of 6) | 100 % (16 of 16)
   Seeding engines | 100 % (75 of 75) | 100 % (62 of 62)
   Projection and match | 100 % (202 of 202) | 97.8 % (176 of 180)
   Admission and duplicate removal | 100 % (63 of 63) | 100 % (64 of 64)
   Kalman fitter | 100 % (107 of 107) | 100 % (40 of 40)
   Output formatter | 100 % (80 of 80) | 100 % (106 of 106)
   Constants and control | 100 % (136 of 136) | 100 % (66 of 66)
   Monitor and readout | 100 % (64 of 64) | 100 % (66 of 66)
   Top level and shared | 100 % (2 of 2) | 100 % (6 of 6)
   Total | 100 % (812 of 812) | 99.4 % (720 of 724)

At that commit every file with points reached 90 % of its line and branch points,
and every file but one reached 100 %. ``gct_match_arb.sv`` had 94.9 % of its branch points
(74 of 78). Two of the four missed arms replace a zero weight by 1 (lines 153 and
626), and the constants check refuses a bank with a zero weight, so they are not
reached in the product. The other two belong to conditions that are constant at
every size the benches build, a block position past the last requester (line 245)
and a build with a single match engine (line 482).

.. list-table:: Cover points other than the assumption covers
   :header-rows: 1

   * - Cover point
     - Hits
   * - ``budget_refused`` (``gct_router_check``)
     - 5
   * - ``follow_stored_last`` (``gct_router_check``)
     - 0, known miss
   * - ``follow_refused`` (``gct_router_check``)
     - 0, known miss
   * - ``queue_full`` (``gct_cand_buf``)
     - 369
   * - ``push_into_drained_slot`` (``gct_cand_buf``)
     - 5,423
   * - ``credit_clamped`` (``gct_match_arb``)
     - 46
   * - ``round_bound_reached`` (``gct_match_arb``)
     - 7,148
   * - ``page_reused_during_replay`` (``gct_unpack``)
     - 9,607
   * - Cover point of every corner test and of every kind of bad-link test
     - Hit

The two known misses are ``follow_stored_last`` and ``follow_refused``. The
simulation follows one randomly picked link, arrival cycle and memory per event,
and no pick has yet landed on a secondary copy written at the last address or on
a refused copy. The router cover proof reaches both.

Exclusions
----------

Code that never runs in the product is excluded by line range in
``dv/coverage/exclusions.txt``, with its reason. The first line of every range is
compared with the source, so an edit that moves the code fails the report until
the range is updated. The cover point inside an excluded range is still reported.

.. list-table::
   :header-rows: 1

   * - File
     - Lines
     - Reason
   * - ``rtl/gct_match_arb.sv``
     - 77 to 83
     - Constant function of the requester types, evaluated at elaboration and never at run time
   * - ``rtl/gct_match_arb.sv``
     - 707 to 770
     - Checker state of the round-bound assertion, inside ``ifndef SYNTHESIS``
   * - ``rtl/gct_match_array.sv``
     - 47 to 54, 59 to 71
     - Constant functions of localparams, evaluated at elaboration and never at run time
   * - ``rtl/gct_match_engine.sv``
     - 52 to 63
     - Constant function of a generate condition, evaluated at elaboration

A whole file is left out by a ``coverage_off`` line in ``coverage.vlt`` together
with a row of ``exclusions.txt`` whose range is ``all``. The report shows such a
file as excluded with its reason and fails when one of the two is missing. No
file is left out this way at present.

The macro branch of ``gct_ram_1r1w`` needs no exclusion, because it is not
elaborated in simulation and so has no points. ``gct_ram_1rw`` is not instantiated
and has no points either.

Layout
======

Every unit is laid out alone through the stock OpenROAD flow on the ASAP7 PDK at
450 MHz (2,222 ps), from ``rtl/gct_prompt.f`` with the unit as top. Setup and hold
are checked at the slow corner (WC) and at the fast corner (BC) after extraction.
The flow reads ``syn/config.mk`` and one constraint file,
``syn/constraints.sdc``. Every input except the clock and every output has a
maximum delay of 667 ps (30 % of the period). The minimum delays stand for the
neighbouring unit's flops at the fast corner. An input has a minimum delay of
29.8 ps, the clock-to-output time of ``DFFHQNx1_ASAP7_75t_R`` driving one flop
input, which is the fastest flop that synthesis maps to. An output has a minimum
delay of -10 ps, minus the largest hold time of those flops
(``DFFASRHQNx1_ASAP7_75t_R``, 9.97 ps). A path across a unit boundary therefore
meets hold when its output half and its input half each meet it in their own
units. Both delays are measured from the clock pin of one register of the unit.
The neighbouring unit sits on the same balanced clock tree, so that pin's
insertion delay stands for the neighbour's and is counted once at each end of a
port path. The clock uncertainty is 50 ps for setup and 20 ps for hold, and hold
is repaired to a margin of 10 ps. The hold uncertainty is lower than that of
setup because both ends of a hold check see the same clock edge. Hold repair
after clock tree synthesis may insert as many buffers as the unit has instances
(``syn/hold_buffers.tcl``), because a register file with its 50 ps hold
time needs several buffers on every input that a port feeds.

Input ports that drive nothing are removed after synthesis
(``syn/unused_inputs.tcl``). The layouts of the two-type build predate the table
write bus, and their units still received both constant banks whole.

A unit that would not route in about two hours on four cores is laid out as one
element of its array, at reduced size, or by its sub-modules, with the parameters
given in the tables. Units larger than about 60,000 cells are laid out by their
sub-modules. A sub-module takes its inputs from registers of its parent, so its
input maximum delay is 10 % of the period (222 ps) instead of the 30 % of a unit
port (``PNR_SUBMODULES`` in ``syn/Makefile``). The match lane has 937.6 ps of
setup slack in its layout of the two-type build, more than the 444 ps between the
two budgets. The sequencer keeps the unit budget, because some of its inputs come
from the link unpacker. The five-parameter Kalman stages of the displaced build
are not in ``PNR_SUBMODULES``, so they are given the sub-module budget with
``INPUT_MAX_SHARE=0.10`` on the command line.

Units are laid out one at a time, each from a clean checkout of the commit in the
table, so a figure belongs to that commit. The stock final report gives the worst
slack over both corners only, so ``syn/corners.tcl`` writes the worst setup and
hold slack and the number of violating endpoints of each corner.
``syn/pnr_row.py`` reads that report, the final report, the routing log and the
DRC report, and prints the row of the table. It fails when a report or a line is
missing or cannot be parsed, and returns an error when a slack is negative or a
DRC or antenna violation is left. ``make -C syn pnr UNIT=<module>`` lays out one
unit and ends with its row, and ``make pnr`` lays out every unit in turn. Layout
is not part of CI.

Layout results
--------------

Cells are the standard cells of the routed unit without fill and tap cells, and
the area is that of every cell and macro except the fill cells. Slack is in
picoseconds. The run time is the sum of the flow steps on a machine shared with
other builds, on two cores for the layouts at eight seed types and on four cores
for the others.

The layouts at eight seed types were made against the minimum port delays of
section "Layout", each from a clean checkout of the commit in its row, two at a
time on two cores each (``NUM_CORES=2``). One stub memory is laid out with its
banks on its 16 register files at 20 % core utilization, because the macros and
their halos do not fit the die of the default utilization. Hold repair after
clock tree synthesis found 556 violating endpoints at the inputs of its register
files and inserted 1,018 buffers. Its first detailed routing was killed by the
out-of-memory killer, and the flow was resumed from global routing, so its run
time counts the second routing only. Duplicate removal is laid out at one region,
with its registered outputs. At one region it has 6,595 cells after synthesis,
and the two regions that ``PNR_PARAMS_gct_dup`` names were not tried. The link
unpacker is laid out at two links. Its hold repair found 414 violating
endpoints after clock tree synthesis and 154 after global routing, most of them
at the data inputs of its register files, and inserted 650 and 218 buffers. The
match lane, one of the 16 lanes of a match engine, is laid out with the input
budget of a sub-module (section "Layout"), and its RTL has not changed since its
commit. The formatter (one lane) failed (section "Known issues"), and the other
units of the prompt build have no layout at eight seed types.

The band rules change none of the modules of the stub memory, link unpacker,
match lane and slope stage layouts. In the package that they import the band rules
add constants and a function and change the candidate and third-stub records,
none of which those modules use, so their layouts hold for the current RTL. A layout of the router at two links and
one region (``make -C syn pnr UNIT=gct_router NUM_CORES=2``, commit ``5779361``)
was stopped in detailed routing for lack of memory with 2,910 violations left, and
it has no row. The seeding engine with its band rules and duplicate removal
across neighbouring regions were laid out at commit ``70a857d``. The first
layout of the seeding engine, with the hold margin of 10 ps of the common
configuration, met setup at both corners but missed hold at the BC corner by
9.7 ps on 19 inputs of its gap reciprocal register file (48,659 cells). The margin
was met by the repair before routing and taken away by routing. The row above is a
second run from clock tree synthesis with a hold margin of 30 ps
(``HOLD_SLACK_MARGIN=30``), which inserted 1,591 hold buffers. Its detailed
routing was killed twice by the out-of-memory killer beside other jobs, at 10.7 GB
and 11.5 GB, and was resumed on four cores with the machine to itself. Its run time
counts the last routing only. Duplicate removal is laid out at the two regions of
``PNR_PARAMS_gct_dup``, the smallest size with a neighbour pass.

.. csv-table:: Layout at eight seed types
   :header-rows: 1
   :delim: |

   Unit | Parameters | Cells | Macros | Area (µm²) | Utilization | Setup WC | Hold WC | Setup BC | Hold BC | DRC | Antenna | Run time | Commit | Make target
   Stub memory (``gct_stubmem``) | ``NumMems`` 1 | 3,339 | 16 | 1,913 | 23 % | 988.0 | 19.2 | 1,236.9 | 7.5 | 0 | 0 | 0:48 | ``f4be64db9030`` | ``make -C syn pnr UNIT=gct_stubmem NUM_CORES=2``
   Duplicate removal (``gct_dup``) | ``NumRegions`` 2 | 14,735 | 0 | 2,373 | 47 % | 935.5 | 19.5 | 1,238.9 | 10.5 | 0 | 0 | 0:32 | ``70a857df5dd4`` | ``make -C syn pnr UNIT=gct_dup NUM_CORES=2``
   Link unpacker (``gct_unpack``) | ``NumLinks`` 2 | 11,808 | 6 | 3,094 | 49 % | 574.5 | 10.4 | 1,164.8 | 3.2 | 0 | 0 | 0:58 | ``f4be64db9030`` | ``make -C syn pnr UNIT=gct_unpack NUM_CORES=2``
   Match lane (``gct_match_lane``) | Default | 5,818 | 0 | 668 | 48 % | 943.2 | 18.7 | 1,435.2 | 10.6 | 0 | 0 | 0:10 | ``fdbb6105e64b`` | ``make -C syn pnr UNIT=gct_match_lane NUM_CORES=2``
   Seeding engine (``gct_seed_engine``) | ``SeedType`` 0 | 50,241 | 1 | 6,863 | 47 % | 140.9 | 45.3 | 949.9 | 12.9 | 0 | 0 | 1:16 | ``70a857df5dd4`` | ``HOLD_SLACK_MARGIN=30 make -C syn pnr UNIT=gct_seed_engine NUM_CORES=4``

The displaced build is laid out by the modules that it adds. The slope stage
``gct_kf_slope`` keeps its copy of ``fit_recip`` in four register files
(``fakeregfile_128x64``). The defaults of that table, 256 constants of 18 bits,
are read by Yosys as a ROM of 4,608 bits, and the stock flow stops on any inferred
memory above ``SYNTH_MEMORY_MAX_BITS`` (4,096 bits). The stage is therefore laid
out with the limit at 8,192 bits, which builds the ROM from cells.

It is laid out at commit ``3856fc3``, which differs from the commit of the
units above only in the cap on hold buffers, and its hold repair stayed below
the stock cap with 52 buffers after clock tree synthesis and 17 after global
routing. Its first detailed routing was killed by the out-of-memory killer, and
the flow was resumed from global routing, so its run time counts the second
routing only.

.. csv-table:: Layout of the displaced build
   :header-rows: 1
   :delim: |

   Unit | Parameters | Cells | Macros | Area (µm²) | Utilization | Setup WC | Hold WC | Setup BC | Hold BC | DRC | Antenna | Run time | Commit | Make target
   Slope stage (``gct_kf_slope``) | None | 9,277 | 4 | 2,299 | 47 % | 470.3 | 29.1 | 1,288.1 | 6.1 | 0 | 0 | 0:23 | ``3856fc374929`` | ``make -C syn pnr UNIT=gct_kf_slope INPUT_MAX_SHARE=0.10 SYNTH_MEMORY_MAX_BITS=8192 NUM_CORES=2``

The other modules of the displaced build have no layout (section "Known issues").

Every row of the next table is of the two-type build, at the commit in its row.
These layouts were made with minimum delays of 100 ps at every input and output.
Those delays did not cover the ports, because no output hold check could fail and
every input was given about 70 ps more hold margin than a neighbouring flop gives,
so their hold figures hold for the paths inside each unit only.

.. csv-table::
   :header-rows: 1
   :delim: |

   Unit | Parameters | Cells | Macros | Area (µm²) | Utilization | Setup WC | Hold WC | Setup BC | Hold BC | DRC | Antenna | Run time | Commit | Make target
   Tracklet pipeline (``gct_seed_calc``) | None | 9,778 | 0 | 1,278 | 49 % | 534.8 | 33.8 | 1,098.3 | 9.9 | 0 | 0 | 0:43 | ``168e2df2c9c5`` | ``make -C syn pnr UNIT=gct_seed_calc``
   Admission lane (``gct_admit_lane``) | One of the 8 lanes | 8,515 | 0 | 1,546 | 50 % | 1,069.8 | 42.6 | 1,304.3 | 10.1 | 0 | 0 | 0:36 | ``44ebe8e2a64e`` | ``make -C syn pnr UNIT=gct_admit_lane``
   Link unpacker (``gct_unpack``) | ``NumLinks`` 2 | 11,632 | 6 | 3,081 | 49 % | 660.6 | 42.6 | 1,119.5 | 7.2 | 0 | 0 | 1:08 | ``e1db70e2834c`` | ``make -C syn pnr UNIT=gct_unpack``
   Stub router (``gct_router``) | ``NumLinks`` 2, ``NumRegions`` 1 | 17,972 | 0 | 2,372 | 53 % | 862.8 | 42.3 | 1,166.7 | 8.4 | 0 | 0 | 0:52 | ``01a37bce7c09`` | ``make -C syn pnr UNIT=gct_router``
   Duplicate removal (``gct_dup``) | ``NumRegions`` 2 | 21,936 | 0 | 3,194 | 46 % | 922.2 | 43.6 | 1,238.2 | 7.6 | 0 | 0 | 0:47 | ``01a37bce7c09`` | ``make -C syn pnr UNIT=gct_dup``
   Control sequencer (``gct_seq``) | None | 9,854 | 0 | 1,181 | 49 % | 496.8 | 56.9 | 686.6 | 13.4 | 0 | 0 | 0:52 | ``01a37bce7c09`` | ``make -C syn pnr UNIT=gct_seq``
   Match lane (``gct_match_lane``) | One of the 16 lanes of an engine | 5,816 | 0 | 667 | 48 % | 937.6 | 43.3 | 1,435.4 | 30.3 | 0 | 0 | 0:28 | ``0ee37dd795d1`` | ``make -C syn pnr UNIT=gct_match_lane``
   Output formatter (``gct_format``) | ``NumLanes`` 1 | 35,987 | 18 | 9,351 | 46 % | 586.0 | 46.4 | 1,085.0 | 10.9 | 0 | 0 | 1:31 | ``9d25ffba6647`` | ``make -C syn pnr UNIT=gct_format``
   Kalman prediction stage (``gct_kf_predict``) | One of the 8 lanes | 35,846 | 0 | 4,747 | 46 % | 178.4 | 42.4 | 1,090.9 | 9.4 | 0 | 0 | 1:19 | ``2fa8cc51f68f`` | ``make -C syn pnr UNIT=gct_kf_predict``
   Monitor (``gct_monitor``) | ``NumLinks`` 1, ``NumRegions`` 1 | 42,606 | 0 | 6,136 | 47 % | 709.5 | 41.2 | 1,137.8 | 5.4 | 0 | 0 | 1:07 | ``a491c64c343f`` | ``make -C syn pnr UNIT=gct_monitor``
   Seeding engine (``gct_seed_engine``) | One of the 16 engines, ``SeedType`` 0 | 44,226 | 0 | 5,839 | 47 % | 190.0 | 43.1 | 905.1 | 8.7 | 0 | 0 | 1:25 | ``01a37bce7c09`` | ``make -C syn pnr UNIT=gct_seed_engine``

The layout of ``gct_seed_calc`` measured the port delays from the ideal clock
edge, not from a register clock pin, with the hold uncertainty of 20 ps and the
margin of 10 ps. In the layout of the admission lane, 9 endpoints violated hold
after clock tree synthesis and were repaired with 9 buffers. In that of the link
unpacker, hold repair after clock tree synthesis found 399 violating endpoints,
most of them at the data inputs of the register files, and repaired them with
639 buffers.

The seeding engine was laid out with its unused constant bank inputs removed,
which leaves 1,788 of its 33,218 ports. Its detailed routing peaked at 12.7 GB.
It was resumed once from global routing, so the run time counts the second
routing only.

The formatter row is of commit ``9d25ffb``, before its stream output
``trk_tlast_o`` was gated by ``trk_tvalid_o`` (one AND gate), and no later layout
of it has passed. Its 18 register files (64x64, nine rows of two) hold the output
buffer of
the track stream. Its detailed routing was resumed once from global routing, so
the run time counts the second routing only.

The monitor row of commit ``a491c64`` has its drop interrupt and readout stream
registered. The two-region layout of duplicate removal at commit ``01a37bc`` has
no registered outputs, and the one-region layout of the eight-type table has them.

Units without a figure
----------------------

The units below have no layout of their own. The cell counts of the prompt units
are of the two-type build.

.. list-table::
   :header-rows: 1

   * - Unit
     - Build laid out by ``make pnr``
     - Reason
     - Make target
   * - Match engine (``gct_match_engine``)
     - One of the 16 engines
     - 112,677 cells, too large to route whole. Its 16 lanes are laid out as ``gct_match_lane`` (4,709 cells each in the hierarchical synthesis). The engine's own 37,333 cells are in no laid-out module
     - ``make -C syn pnr UNIT=gct_match_lane``
   * - Kalman lane (``gct_kf_lane``)
     - One of the 8 lanes
     - About 261,000 cells. Its prediction stage ``gct_kf_predict`` is laid out. The stages ``gct_kf_gain`` (86,005 cells) and ``gct_kf_commit`` (88,499) are each too large to route alone on this machine and were not tried. ``gct_kf_recip`` (34,960 cells) has 9,393 ports and failed. At 45 % and 8 % core utilization there are too few pin positions, and at 6 % the die that the ports need gives a routing grid on which detailed routing ran out of memory at 21.1 GB. The rest of the lane is 16,725 cells, of which 9,229 are in its four delay lines
     - ``make -C syn pnr UNIT=gct_kf_recip``
   * - Control (``gct_ctrl``)
     - Full size
     - About 214,700 cells, of which ``gct_const_regs`` with both constant banks holds 205,506 and is too large to route. The sequencer is laid out as ``gct_seq``, and the rest of the unit is 529 cells
     - ``make -C syn pnr UNIT=gct_seq``
   * - Five-parameter update (``gct_kf_update5``)
     - Its stages ``gct_kf_residual5`` and ``gct_kf_cols5``
     - It holds ``gct_kf_recip`` and the five-parameter versions of ``gct_kf_gain`` and ``gct_kf_commit``, whose four-parameter versions are each too large to route alone on this machine, so it was not tried. Its residual and column stages have no finished layout (section "Known issues")
     - ``make -C syn pnr UNIT=gct_kf_residual5 INPUT_MAX_SHARE=0.10``
   * - Triplet engine (``gct_seed_triplet``)
     - One engine of type 8
     - 81,933 cells in its timing run (architecture manual, section "Triplet engines"), more than a layout of one module can take on this machine. Its layout has not been tried
     - ``make -C syn pnr UNIT=gct_seed_triplet``

Known issues
============

A test that fails because of an issue below is listed in ``dv/known_failures.txt``
and does not fail ``make test`` (section "Regression runs").

.. list-table::
   :header-rows: 1

   * - Issue
     - Reason or status
   * - The displaced build misses its efficiency and fit accuracy targets
     - On the four quick events of seed 1 at commit ``f08bfa7`` the chip, equal to the reference model in the bench steps, finds 84.38 % of the tracks in acceptance (81.25 % at commit ``92f24ac``) against the 90 % target and gives RMS ratios of 1.239, 1.206 and 1.174 for ``rinv``, ``phi0`` and ``d0`` against 1.05, mostly on tracks of pair seeds (section "Displaced build"). Only the measure steps ``dmeas-efficiency.measure`` and ``dmeas-fit.measure`` are listed in ``dv/known_failures.txt``. The full-size runs were not made. On the reference model at full size the displaced build finds 85.56 % (6,782 of 7,927 tracks in acceptance), 12 tracks fewer than the 85.71 % measured on the same events at commit ``3fb2459`` and above the 85.54 % that followed it. Because a lower-band copy forms no pair, a pair across a region edge is formed in the region below only where its upper stub lies in the lower edge band of its own region, which the default ``pair_dphi`` of seed types 2 to 10 does not ensure. The same model with lower-band pairs allowed finds 86.16 %, but the two edge bands of a region would then share its visit order and seed buffer, which a flood of one band must not reach
   * - Prompt-build record proofs not passing at the head
     - ``dv/eqy/records/run.sh a16f740`` fails its formatter proof at commit ``f339bdf``, because spy capture added ports to the formatter after the gold commit, and the Kalman lane proof had not ended there (section "Unit tests"). The other five record proofs pass there. Admission and duplicate removal follow other rules after ``f339bdf`` (guests by primary copies alone, removal across neighbouring regions), so the proofs of the admission lane, admission, duplicate removal and ``gct_dupr`` against ``a16f740`` cannot pass at the head and were not run
   * - ``make seeds`` not run at eight seed types
     - The top-level tests run on seed 1 in ``make test`` and on seeds 1 to 10 in ``make seeds``, which was not run at eight seed types
   * - ``make ci`` misses its time target on two cores
     - The run on two cores at commit ``e59504f`` took 3,971 s against the 2,700 s of the target, with 7,893 s of CPU, and an earlier run at commit ``a16f740`` took 4,295 s (section "Run of ``make ci``"). The builds of the two top-level benches take most of the difference
   * - Bit-true fit of the split differs from the chip on some tracks
     - ``make fit-split CHIP=build/meas/full/fit.trk`` at commit ``a16f740`` finds the bit-true fit equal to the chip for 3,880 of the 3,957 tracks that it compares, and fails (section "Fit accuracy split"). The 77 other tracks have not been examined. The fit accuracy of ``meas-fit`` on the same events meets its target
   * - Seed types 4 to 7 have no quota in the default constant set
     - The default set gives the match and fit quotas to seed types 0 to 3, so the efficiency and isolation figures at the default constants come from those four types. Seed types 4 to 7 are matched and fitted only in tests that load quotas for them (``boundary``, ``single_tracks``, ``flood_boundary``, ``grant_counters``, ``fairness_quick``) and in ``make fairness``. No efficiency figure with quotas for all eight seed types has been measured
   * - Arbiter proved at two requesters only
     - The arbiter proofs of ``make formal`` build one region with seed types 0 and 1, and the induction step did not finish at four or at eight requesters (section "Formal proofs"). At the 64 requesters of the build, the grant bound, the truncation counts and the grant counts are checked by the concurrent twins of the properties in simulation only. A run on a copy without the credit cut, which should fail, did not finish within 600 s. Router port truncation is covered by ``unit-router`` only
   * - Table copies at the units not laid out
     - Each unit keeps both banks of the tables that it reads in ``gct_table_copy`` instances, filled over the table write bus, with the gap and fit reciprocals in register files and APB read-back from the control unit's own RAM (architecture manual, section "Constant tables"). No unit with table copies has been laid out
   * - Register-file count of the ASAP7 build
     - The build needs 1,564 macros (section "Synthesis and timing"). A stub memory bank takes two ``fakeregfile_32x46``, because the 61-bit entry is not packed to the 46 bits of one macro (architecture manual, section "Memories"). Only one stub memory with its 16 macros is laid out, and no floorplan of the whole block has been tried
   * - Layout at eight seed types
     - One stub memory, duplicate removal at two regions, one match lane, one seeding engine (with a hold margin of 30 ps) and the link unpacker at two links are laid out at eight seed types without violations against the current minimum port delays (section "Layout results"). The formatter (one lane) has no layout at eight seed types. Its two attempts, on RTL that has no commit in this repository, failed, the first killed by the out-of-memory killer in detailed routing at 10.1 GB and the second in detailed placement, which could not place one cell (DPL-0036). The match engine's own logic, three stages of the Kalman lane and the units with table copies have no layout (section "Units without a figure")
   * - Displaced build laid out in part
     - Of the modules that the displaced build adds, only the slope stage of the five-parameter Kalman lane is laid out (section "Layout results"). The residual stage ``gct_kf_residual5`` (58,763 cells after synthesis) and the column stage ``gct_kf_cols5`` (45,827) have no finished layout, the five-parameter update ``gct_kf_update5`` was not tried, and the triplet engine has not been laid out (section "Units without a figure")
   * - ``make synth`` has not finished at eight seed types
     - No run at eight seed types has mapped every class. ``make synth`` was not run at this release for lack of machine time, so there is no synthesis or timing figure of the whole eight-type design (section "Full design"). Every unit is timed on its own, at a reduced size where needed (section "Synthesis and timing")
   * - Table copy proofs not run at this release
     - ``make eqy-tables`` needs as gold a commit whose units decode the table write bus into registers of their own. In this repository's history the bus and the table copies arrive in the same commit, so there is no such commit and the proofs were not run (section "Table copy proofs")
   * - Full-design timing rests on two workarounds of OpenSTA
     - ``make synth`` delays only the inputs that reach a timing arc and spreads them over virtual clocks, because the arrival search of OpenSTA with thousands of delayed inputs does not end (section "Full design"). Both are exact for ideal clocks, and the checks of the two-type build gave the same slacks with and without them
   * - Negative slack of two Kalman stages in their own runs
     - In the ``make synth`` run of the two-type build, ``gct_kf_predict`` and ``gct_kf_update`` fail in their own runs against the generic input delay of 30 % of the period. In the Kalman lane the same path starts at a register and has positive slack (section "Full design")
   * - Netlist checks on some units only, none at eight seed types
     - Netlist simulation passes for the formatter, the link unpacker and the monitor only. Control and admission with duplicate removal ran out of memory in the build, and the whole design was not built. Reset from X was not run on the seeding, match, fitter and stub memory units or the whole block (section "Netlist checks"). None of these checks was run at eight seed types
   * - Unit benches wait for table writes
     - The unit benches load their tables over the table write bus, one entry a cycle. The seeding benches start their events at the slot rate, and an event that needs reciprocal tables of its own is held back behind fillers until its writes are out, so only about 40 % of their events are of the directed and random kinds. The match bench starts back to back only the events that keep the tables of the event before. Every unit bench that uses the bench writer fails when a window starts before the writes of its bank are out.
   * - Candidate buffer queue bound checked in simulation only
     - When both rows of a cycle belong to one region, the second waits in a queue shared by the regions, which holds at most 16 rows at eight seed types. The bound rests on the schedule (architecture manual, section "Memories") and is checked by the assertions ``queue_has_room`` and ``no_read_of_queued_page``, not by a proof. The reduced match build of ``make -C syn timing-gct_match`` sends every write to one port, so synthesis removes the queue there
   * - Coverage is not part of CI and was not measured at eight seed types
     - The instrumented run of the two-type build took 947 s with two parallel jobs at commit ``695f61b`` (section "Coverage"), more than CI can hold beside its other steps
   * - Two mutant proofs at a reduced size
     - In ``make mutants`` the proof of M27 takes duplicate removal at one region, that of M38 the candidate buffer at two regions and that of M18 the match unit at one region and one engine, because every region and engine is built by the same loop and the loop of M18 runs over the seed types alone (section "Equivalence proofs"). The other regions and engines are covered by that argument. M38 was also proved at eight regions by hand (section "Results"), and M27 was not
   * - Registered unit outputs not checked at eight seed types
     - ``make -C syn boundary`` synthesizes ten units, duplicate removal at full size among them, and was not run at eight seed types for lack of machine time and memory
   * - Readout isolation with both streams stalled
     - ``readout_isolation`` and ``make readout-long`` stall the readout stream while the track stream is always ready, so readout stalls together with track backpressure are not covered. In the quick test the stall ends at about cycle 3,030, when the bench drains
   * - Proofs from reset assume a reset of one clock edge
     - The mutant proofs of reset values start from a reset that lasts at least one clock edge, as the reset synchronizer of the block gives. A unit driven directly by a shorter reset pulse is not covered
   * - Spy capture and the displaced build are specified ahead of their design review
     - The specification of spy capture keeps the raw words of two events around each early decision and sends records in segments of at most 64 words, which goes beyond the architecture plan and has not been reviewed. Its check of the arithmetic of the displaced build was made with scratch scripts outside the project. In that check the z prior of seeds from outer layers stays narrow because of the half-range limit of S22, which held tan lambda and z0 at 1.03 to 1.04 of the double-precision resolution. The limit applies to prompt seed types 4 to 7 as well, whose fit accuracy has not been measured
   * - Unit benches whose stimulus does not follow the seed
     - The router, stub memory and unpacker benches use their own generator, so their seeds change only the random initial values
   * - A flood of a region's edge band can add a track of the band's stubs to the neighbouring region
     - A flood of a region's upper edge band leaves the region above it every pair of two primary copies, its triplets and its seed buffer positions, and it truncates none of that region's own stubs while the region holds at most 24 per memory (architecture manual, section "Edge bands"). The copies of the band's stubs are still the neighbour's data, so a track of the neighbour whose match windows reach into the band, or one that the band's stubs form with the neighbour's own stubs, can change or be added. ``flood_edge_band`` passes on seeds 1 to 10 in the prompt build and on 9 of the 10 seeds in the displaced build (``make tb-flood_edge_band SEED=<n>``, with ``TB_BUILD=displaced``, commit ``a8347a6``). On seed 3 of the displaced build one of the 12 events gives region 5 a third track, of seed type 8 and index 3, made of four copies of the flooded band of region 4 in L3 to L6 and one L2 stub of region 5 itself. Its L1 position lies in region 5, which therefore owns it, and the chip equals the model. The run is not listed in ``dv/known_failures.txt``, because CI runs seed 1 only
   * - Boundary tracks that neither region finds
     - A lower-band copy forms no pair, so a track whose seed pairs need a copy of the lower band is seeded only in the region below, which can miss its projection layers beyond the edge band (interface specification, section "Pairs and the issue deadline"). An example in the prompt build is a track of pT 2.48 GeV with L1 and L2 in region 3 at local phi 15,270 and 15,871 and L3 to L6 in region 4 at 185 to 3,016: region 3 matches one projection layer with each seed type, and region 4 holds the L2 stub only as a lower-band copy, so no candidate forms. A sweep of the rules alone, without windows, cuts or pile-up, loses 2.2 % of prompt tracks at pT 2 to 2.5 GeV, 1.2 % at 2.5 to 3 GeV and 0.3 % at 3 to 4 GeV, none above 4.5 GeV, and 1.6 to 1.8 % of displaced tracks in reach of a triplet type at pT 3 to 5 GeV. The efficiency events draw pT from 3 GeV, below which the loss is not measured. Pairing the lower band as well would need the two bands to keep fixed shares of the issue cycles and seed positions, so that neither moves the other, and that is not built. The displaced efficiency on the model falls to 85.56 % from 85.71 % for this reason (first row)
   * - A flood can reach a neighbour's own stubs, grants and region cap
     - The band limits leave a memory's own stubs untouched only while it holds at most 24 of them, since the band copies of a flood can take the last places of the 32 first. With match quotas above a region's 14 grants, which the constants check accepts, the seeds that a flood adds on the upper band ask for passes in the deficit round-robin of the neighbour and can take grants from its own seeds. The tracks that the copies add to the neighbour take places under its region cap. In each case a track of the neighbour that holds no stub of the flooded region can change. The default quotas need exactly the 14 grants of a region, and no test floods a region whose own memories hold more than 24 stubs or whose quotas exceed its grants
   * - The odd free write port can go unused
     - Of an odd number of ports that the primary copies leave in a cycle, the lower band may take the larger share. When only upper-band copies arrive with three primary copies, the upper-band copy is refused while a port stays free (interface specification, section "Routing")
   * - Duplicate removal compares layers before chi-square
     - The requirement keeps the best chi-square of duplicates. The rule keeps the track with more hit layers and compares the total chi-square between tracks of equal layer count, because a total chi-square grows with the number of layers and would otherwise favour the shorter of two fits. A 6-layer track of chi-square 40 therefore stays against a 5-layer one of 10
   * - Reduced builds drop copies to regions that are not built
     - Below eight regions the router drops a copy whose neighbour region is not built without counting it. The unit benches at one and two regions are the only builds of that kind
   * - A flood moves a boundary track to the neighbouring region
     - Duplicate removal compares the fits of a boundary track in the two regions and keeps one. When a flood of one region truncates or changes that region's fit, the neighbour's fit is sent instead, so the neighbour's words change although the track holds no stub of the flood. On seed 1 of ``make test`` the quick isolation measurement finds this in 1 of 4 events for the flood of region 2 (regions 1 and 3 each send a track that region 2 sent before) and in 1 of 4 for the flood of seed type 0 of region 5 (region 4). Every run equals the model and every track is sent once. ``meas-isolation`` is listed in ``dv/known_failures.txt``. The full-size isolation runs were not made with these rules
   * - ``isolation`` of the displaced build stops on its starting condition
     - The test asks that the arbiter state before the probe after the flood differ from that before the probe after the quiet event, so that the probe meets another grant order. With the grants divided between the regions, the model gives every region the same pointer and credit at both probes in the displaced build on seed 1, and the test fails before its comparison. It passes in the prompt build. The stimulus was not changed in time, and ``dtb-isolation`` is listed in ``dv/known_failures.txt``
   * - ``make spy-full-long`` fails its stimulus check
     - On seed 1 the 120 events keep one record with raw words where the test asks for at least three, because nearly every event is kept at its late decision and holds the buffer into the next kept event. Every one of the 52 records sent equals the model. The test is outside ``make test``
   * - Alignment search after a restart checked from cycle 1017 only
     - The specification takes headers from cycle 1014 of the last event in flight, but the alignment model of the top-level bench (``drain_end`` in ``dv/tb/tb_pkg.sv``) aligns only on headers after cycle 1016, and no test sends headers in cycles 1014 to 1016 of that event. A fault in those three cycles would not be caught
   * - Register timings that the specification leaves open
     - The specification does not say what a change of ``ALIGN_CFG`` means in the middle of a slot with traffic. The link checks follow ``LINK_EN`` at the event's cycle 0 and spy capture follows it cycle by cycle, which ``spy_link_enable`` checks by enabling a link in mid-event. The other top-level tests change those registers only between events and read the status far from slot edges, so a fault at those edges would not be caught
   * - Mutant draws may pick lines that only an assertion reads
     - ``dv/mutants/draw.py`` drew M58, which changes ``held`` in ``gct_format_emit``, a signal that only the ``output_valid`` assertion reads. It is equivalent in the product and killed by that assertion alone. M92 sets ``valid1_q`` of ``gct_kf_slope``, which only the ``radius_normalized`` assertion reads, at reset. That assertion did not fire, and eqy proves the mutant equivalent
   * - Duplicate mutant rows
     - Two rows that came back on the lines that took over their jobs repeat a drawn row: M25 is the same fault on the same line as M82, and M45 as M67. Each pair is run and counted twice
   * - Unused arbiter bank input
     - ``gct_match_arb`` keeps its ``bank_i`` port, which the credit cut no longer needs
   * - Bad-link tests rest on conventions outside the specification
     - The specification gives the links no layer groups and has no per-link flag register or link interrupt. The bad-link tests take the layer groups of the event generator (link ``3r`` carries L1 and L3, ``3r + 1`` L2 and L4, ``3r + 2`` L5 and L6) and check the flag as the link's bit of the error mask in the event header and the readout record
   * - Simulator faults worked around
     - Verilator 5.052 drops a struct field of a wide register assigned field by field (``make repro-verilator_wide_field``, worked around in ``gct_cand_buf``), writes out-of-range packed indices into other bits (``make repro-verilator_packed_index``, no longer reachable because the match unit keeps its indices in range) and counts no hit for an ``if`` or ``case`` arm that ends in ``return`` (``dv/coverage/return_arm.sh``). The kill of mutant M41 rests on how Verilator handles an index past the end of a vector. In SystemVerilog the mutant is equivalent, and the table counts it as killed
