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
cycle timing. The stored stubs, seeds, candidates and fitted tracks of the event
are returned with the words and the counter increments, so a unit test can check
a single step.

The model has no notion of time. The testbench finds the alignment cycle, calls
the model once per slot, swaps the banks at the slot where a swap takes effect,
and keeps the registers, the counters and the readout FIFO. Page drops under
backpressure are applied by the testbench scoreboard, which removes the words of
a dropped event and sets the page drop bit of its readout record.

Testbench
=========

The top-level testbench (``dv/tb/tb_top.sv``) holds one ``gct_top`` with
``Build = BUILD_PROMPT``, a link driver for each of the 24 links, an APB master, a
sink on each output stream and a scoreboard. The clock runs at 450 MHz. Cycles are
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

Link drivers
------------

A test builds a list of events and queues the frame of every link for every
event, one slot after the other, so consecutive events fill consecutive slots. A
list queued while the links are idle and the block is aligned starts at the next
slot boundary. The driver places the header with the event tag in cycle 0, each
stub in its arrival cycle and the trailer in the cycle of the last stub, or in
cycle 1 when the last stub arrives in cycle 0. A trailer delay moves the trailer
later. The trailer carries the CRC-32 of the header and of every stub up to and
including the trailer cycle. Data lines carry random values while their valid is
low.

Faults are set per link and per event.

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
chain of seed type ``s`` has one stub on each of L1 to L6 at the layer radius,
with phi and z linear in r. The phi slope is at most 2.5 phi units per r unit,
inside the ``rinv_max`` cut of 2.97. The L1 and L2 stubs of a type 0 chain lie
below ``-(z_band + 16)``, those of a type 1 chain above ``z_band + 16``, and the
line crosses r = 0 within 600 z units of z = 0. The L3 to L6 stubs are moved off
the line by up to one phi unit, and in z by up to 4 units on L3 and 100 units on
L4 to L6. A chain keeps every stub at least 64 phi units inside the edge bands of
one region, unless a boundary chain is asked for, in which case every stub lies
inside the edge band on one side. Noise stubs take a random layer, phi and z
within 6000 z units, and an r within 8 units of the layer radius. Stubs go to
random free link cycles, and a full event fills all 72 cycles of every link.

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

Each sink asserts that TVALID, TDATA and TLAST hold while a word waits.

Scoreboard
----------

The scoreboard keeps its own copy of ``CTRL``, ``LINK_EN``, ``ALIGN_CFG``,
``IRQ_ENABLE`` and both constant banks. A write that completes without
``PSLVERR`` takes effect from the next cycle, and a constant write is passed to
the model with ``set_const``. While the run bit is set and no event is in flight,
the first cycle with a majority header becomes cycle 0 of slot 0 and ``align`` is
called on the model. The tests send no header within eight cycles of setting the
run bit.

Every slot is captured from the link ports as a ``slot_in``, with the enables and
the threshold of its cycle 0, and ``run_slot`` is called after cycle 71. The
model must find the same slot valid and the same tag as the scoreboard's own vote.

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
readout record is expected with tracks sent 0, no region-cap drops or overflow, the
output truncation flag clear and the page drop bit set, and its region-cap drops
and overflow are not added to the counters, because the report of a dropped event
has no cap or overflow counts.

Readout records are compared word by word, in event order, with ``TLAST`` on word
3 only. A record that never arrives, because the next record belongs to a later
event or the test ends, counts as dropped. The specification gives no cycle for
the record write, and the formatter may finish at any point of its window, so the
scoreboard takes the write to lie between cycles 720 and 1024 of the event. A
record may be dropped only if fewer than four FIFO words were free in cycle 720,
and must be dropped if fewer than four were free in cycle 1024. The free words
follow from the records written before it and the words accepted.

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
the sum of the model's increments, saturated at 16 bits. The page drops and the
readout records dropped and written are compared with the scoreboard's own counts.
``STATUS``, ``IRQ_STATUS``, ``EVENT_COUNT`` and ``irq_o`` are checked last.
``EVENT_COUNT`` is expected to count the non-empty slots since reset.

Corner tests
------------

The tests named ``corner_*`` take no expected value from the reference model.
``dv/tb/tb_rules_pkg.sv`` holds a second, smaller implementation of the
closed-form rules, written from the interface specification alone: routing,
seeding, matching, admission, the fit arithmetic, duplicate removal, ranking and
the header, track words and readout record of one event. It grants every eligible
seed and stops a test whose events need more than 112 passes, because it does not
follow the grant loop. A corner test captures the words at the ports and compares
them with these rules while the scoreboard compares them with the model, so a rule
that the model and the design get wrong in the same way fails the corner test.
Every corner test first checks that its stimulus reaches the corner, and fails if
it does not.

Each corner test was also run, from a copy of the tree, on a behavioural stand-in
of ``gct_top`` that the testbench had at the time. In the copy one rule of the
reference model or of the block state was changed, so that the stand-in and the
scoreboard shared the wrong rule. The stand-in has since been removed from the
testbench, and the copies are not kept.

.. list-table:: Wrong rules caught, seed 1
   :header-rows: 1

   * - Test
     - Rule changed in the copy
     - Corner test
     - Older test of the same corner
   * - ``corner_boundary``
     - A candidate with a secondary innermost stub is not dropped as a guest
     - Fails, no guest in the record
     - ``boundary`` passes
   * - ``corner_range_edges``
     - The tracklet ``rinv`` wraps to 18 bits instead of saturating
     - Fails, 11 tracks in the header instead of 10
     - ``range_edges`` passes
   * - ``corner_empty_between``
     - The port limit is five copies per memory and cycle instead of four
     - Fails, router counts of the first saturated event
     - ``empty_between_full`` passes
   * - ``corner_crc_last_word``
     - A link that fails keeps its stubs
     - Fails, port truncation flag set in the header
     - ``crc_last_word`` passes
   * - ``corner_swap_last_cycle``
     - A swap takes effect at the first slot start one cycle after the request
     - Fails, event 3 carries the new helix
     - ``swap_last_cycle`` fails too, on the pending bit

Each corner test has one cover point in ``dv/tb/tb_corner.svh``, and ``make
coverage`` lists them with those of the RTL. They were measured with the five
corner tests alone (``make tb-<test> COVERAGE=1`` with seed 1, then ``make
coverage``), so the report of that run fails on the data of the other tests and on
the file targets. The full coverage run has not been repeated with them.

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

The run of ``tb-corner_range_edges`` saturates z projections at both limits and an
L6 phi projection at its maximum, and the hit masks of the track words follow the
saturated values. The report still counts no hit on the two saturation arms of
``sat_par`` in ``rtl/gct_match_proj.sv``, and the RTL was not examined to find out
why.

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
CRC. The scoreboard compares both
runs with the reference model as in every other test.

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

A port monitor applies the link checks of the specification to the failing link.
It must find the injected cause in every event of run A and no cause in run B.
The link's three counters are read over APB in cycle 36 of every slot, from slot 0
until 17 slots after the last event. In run A the counter of the injected cause
must rise by exactly one between consecutive reads, in as many consecutive slots
as there are events, and stay unchanged otherwise. In run B all three must read 0.
The link error mask of every header and readout record must hold exactly the
link's bit in run A and be zero in run B. The runs are then compared word for
word. The headers and the first readout record words are compared with the
link's error bit masked, and the track words and the other record words in full.
Every counter except the link's own three, ``STATUS``, ``IRQ_STATUS`` and
``EVENT_COUNT`` must also be equal after the outputs have drained.

The interface specification has no per-link flag register and no interrupt for a
link failure. The link's flag is therefore checked as its bit of the error mask in
the header and readout record, and the interrupt status only as equal in both
runs.

A test fails as void when an event has no stub on the failing link, or when the
reference model gives the same words for every event whether the link passes with
its stubs or sends none. On seeds 1 and 2, between 18 and 20 of the 20 events
change with the link's stubs.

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
whenever it passes. On seed 1 it took 2,524 s with two tests at a time, and
between 195 and 200 of the 200 events changed with the link's stubs.

Running
-------

The rules are in ``dv/tb/tb.mk``. ``make tb-build`` builds the testbench into
``build/tb`` from ``dv/tb/files.f``, the reference model and ``dv/tb/tb_files.f``.
``make tb-<test>`` runs one test on that build with ``SEED`` (default 1), and
passes when the simulation exits with 0 and prints a line starting with ``PASS``.
A test does not rebuild the bench, so ``make tb-build`` must run first. The tests are
listed in ``dv/tb/tests.txt``, and ``make tb-tests`` runs them all. The bench is
built only against the RTL.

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

Test plan
=========

Every test ends with the counter, status and interrupt checks of the scoreboard.
The status gives the result on the design with seeds 1 and 2, as run by ``make test``.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Status
   * - ``smoke``
     - Register reset values, ``PSLVERR`` on an unmapped read and on a write to ``ID``, four single-track events, then ``COUNTER_CLEAR``
     - Passes
   * - ``random``
     - 20 events of one to six chains and up to 80 noise stubs, with random header bits 31:12, trailer delays and idle insertion
     - Passes
   * - ``empty_between_full``
     - Full events with 48 chains each, separated by empty slots
     - Passes
   * - ``crc_last_word``
     - Full events in which the last stub of link 0, 11 or 23 is corrupted, so the link fails on its CRC while the other full links pass
     - Passes
   * - ``full_links``
     - Three events with 72 stubs on every link, 1728 per event
     - Passes
   * - ``boundary``
     - Chains inside the edge band on either side of regions 0, 7, 3 and 4, for both seed types, found in two regions and sent once
     - Passes
   * - ``range_edges``
     - Every stub field at the edges of its range, layers 6 and 7, tags 000 and FFF, header bits 31:12 set, chains at the ``rinv_max`` cut and stubs on the edge and z bands
     - Passes
   * - ``spurious_header``
     - Headers on twelve links and on one link before alignment, neither aligning, then a wrong tag on link 0, a tag shared by links 1 to 13 only, and a second header on link 5
     - Passes
   * - ``link_errors``
     - Every link fault and a disabled link carrying a bad frame, then random faults
     - Passes
   * - ``swap_last_cycle``
     - Shadow writes and read-back during traffic, a swap request completing in cycle 71, a second request while pending, writes to banks in use, the old bank freed after its last release, a refused swap and the swap interrupts
     - Passes
   * - ``backpressure``
     - A last word accepted in cycle 720 of the event eight slots later (dropped) and one cycle earlier (kept), then random and long track stream stalls against the drop rule
     - Passes
   * - ``readout_backpressure``
     - Readout stream held low for long stretches while the track stream stays on time, records dropped and counted, and the readout drop interrupt
     - Passes
   * - ``readout_fifo_edge``
     - Readout stream held low until the FIFO is full, then four words accepted from cycle 760 of event 17 and four from cycle 700 of event 19, whose record must then be written
     - Passes
   * - ``reset_mid_traffic``
     - Reset while events are in flight, an APB read started in reset, then frames and an APB write in the first cycle after reset, and a new alignment
     - Passes
   * - ``swap_first_cycle``
     - Shadow writes during traffic that change every track word, a swap request completing in cycle 0 and a second one in cycle 70 while it is pending, both taken at the next slot start, a request in cycle 69 taken at the next slot start, and writes to the active, pending and old bank refused with their values read back
     - Passes
   * - ``single_tracks``
     - One track per event in every region for both seed types, so in both z halves, each sent once with its own region and type
     - Passes
   * - ``central_track``
     - A track whose L1 and L2 stubs lie inside the z band, seeded in both halves and sent once as a type 0 track after one merge, in four regions
     - Passes
   * - ``last_cycle_stub``
     - Two chains with every stub in cycle 71, where each link sends its only stub and its trailer, and six copies for one memory in cycle 71, of which the two on the highest links are refused
     - Passes
   * - ``reset_ports``
     - Reset while words wait on both streams, then in the first cycle after reset an APB write of the run bit started in reset completes, both TREADY rise and every link sends a header, which does not align because the run bit counts from the next cycle
     - Passes
   * - ``isolation``
     - One event sent after a flood of region 2 and again after a quiet event, starting the grants at different requesters, with equal headers and track words
     - Passes
   * - ``merges``
     - Two events of 40 chains near z = 0, five per region, where every chain is seeded in both halves and gives a track after the merge
     - Passes
   * - ``corner_boundary``
     - Fifteen chains in the edge bands of five regions, one per event and ten of them outside the z band. Each is sent once by its home region with the home phi0, and the record and the guest and merge counters show one guest (two for a chain in the z band, which also merges once at home). Every word of each event is also compared with the rules
     - Passes
   * - ``corner_range_edges``
     - Fourteen seed pairs that put ``rinv``, ``tanl``, ``phi0`` and ``z0`` exactly at, above and below their 18-bit limits, z projections past both limits with a stub only in the window of the saturated value, an L6 phi projection past its maximum with a stub only in the window of the wrapped value, a phi0 update that saturates in the fit and layer chi-squares at their clamp. Both events are compared word for word with the rules, with constants that make the fit move only phi0 of type 0
     - Passes
   * - ``corner_empty_between``
     - An event without stubs between two saturated events, in which regions 0 to 3 overflow their L1 and L2 memories and regions 4 to 7 carry seven chains of each seed type, more than the fit quotas and region caps take. The empty event's header of zero tracks comes in cycle 1024, and both neighbours are compared word for word, 32 tracks each with the full fit, with their router, pair, seed-buffer and fit truncation and cap drops also read from the counters
     - Passes
   * - ``corner_crc_last_word``
     - A corrupted stub in cycle 71 of one link, together with its trailer, between two clean events. The router counts of that event are those of the other links alone, the link flag and its CRC counter are set, and the next event counts the link's stubs again
     - Passes
   * - ``corner_swap_last_cycle``
     - A swap request completing in cycle 71, between banks that differ in ``gap_recip`` and carry zero initial covariance, so each track carries its seed helix. The events up to the next slot keep the old helix, and the event of the slot start after that takes the new one. Every word of each event is also compared with the rules of its bank
     - Passes
   * - ``bad_link_tag_l1l3``, ``_l2l4``, ``_l5l6``
     - 20 generated events run with one link of the layer group failing on its tag in every event and again with the link sending empty frames. Equal words with the link's error bit masked, the bit set in every header and record, the header counter rising by one for every event
     - Passes
   * - ``bad_link_crc_l1l3``, ``_l2l4``, ``_l5l6``
     - The same with the link failing on its CRC, by a bad trailer and by a corrupted last stub, and the CRC counter rising for every event
     - Passes
   * - ``bad_link_frame_l1l3``, ``_l2l4``, ``_l5l6``
     - The same with the link failing on its framing, by a missing trailer, a spurious header, a spurious trailer or a stub after the trailer, and the frame counter rising for every event
     - Passes
   * - ``apb_map``
     - Every address from 0x0000 to 0x0FFC after reset, after writes to every read-only and unmapped address of that range, and while events run, against the register tables: reset values, wait states, ``PSLVERR`` and a zero read at unmapped addresses (cause 3 of each link, seed types 11 to 15, 0x0E94 to 0x0EFC and one address in 128 above), counters of the seed types that are not built reading 0, and a write of 0 to ``COUNTER_CLEAR``
     - Passes
   * - ``apb_tables``
     - Every offset of bank 0 after reset, with ``PSLVERR`` at the offsets that hold no entry, every entry of bank 1 written with ones and read back at its width after all writes, bank 0 refusing writes while active, and both banks read while events run
     - Passes
   * - ``const_check``
     - Seventeen swap requests with the run bit clear, each rule of the constants check at and one over its limit (fit quotas summing to 12 and 13, ``NumRegions * sum(weight)`` of 112 and 120, a zero weight, caps summing to 64, 65 and 127), quotas and weights of seed types that are not built, and the lowest code of several failing rules, with the bank, pending bit, code, ``SWAP``, interrupt status and ``irq_o`` after each request
     - Passes
   * - ``limits``
     - Two events at and one over the port limit (four copies for one memory in a cycle, edge copies among them, and z-band stubs that copy to both halves), the budget of 32, the pair issue deadline (47 and 48 pairs) and the seed buffer (16 and 17 seeds), then two events at and one over a fit quota, a region cap and a match quota of 5 set in bank 1 before the run. The model's counts must show each event at its limit
     - Passes
   * - ``stream_patterns``
     - Track and readout TREADY low in every other cycle under events of 40 chains, low in cycle 1024 of every slot, low for 30 of every 73 cycles, and held low for 20 slots before a slow drain, with page drops of events that carry region-cap drops
     - Passes
   * - ``irq_run``
     - Alignment lost after two empty slots in a row and not after one (``ALIGN_CFG`` loss of 2), writes of zeros and of unused bits to ``IRQ_STATUS``, each bit cleared alone, swap done, swap refused and readout drop while events run, and ``irq_o`` against the status and enables at every read
     - Passes
   * - ``link_enable``
     - Enables and threshold changed between events: link 0 disabled with a wrong tag and another disabled link with a bad CRC, twelve links against a threshold of 13, a threshold of 0 with a different tag on every link, a threshold of 24 with one header missing, and the lowest twelve links disabled
     - Passes
   * - ``run_restart``
     - The run bit cleared in cycle 31 of a slot while events run, set again while events are in flight, so that the new alignment waits for the emission strobe of the last event, then a swap with the run bit clear and the run bit set again
     - Passes. Its first version found that the specification did not say until when an event counts as in flight for this rule, and took the constants release, while the block waits for the emission strobe. The specification (section "Alignment and slots") now names the emission strobe, and the scoreboard follows it
   * - ``reset_state``
     - Reset with a swap pending, both banks changed and bank 1 active, then every register, every entry of bank 0 and a sample of bank 1 at its reset value, and events after it
     - Passes
   * - ``swap_positions``
     - Twenty swap requests completing at distinct random cycles of the slot while events run, between banks that differ in every quality bit, each taken at the first slot start at least three cycles after it
     - Passes
   * - ``counter_clear``
     - A write of 0 and of every bit but bit 0 to ``COUNTER_CLEAR`` that clears nothing, a clear after a burst of busy events with link faults, then a clear at a random cycle inside a burst, after which each counter lies between the sums of the events wholly after the clear and of those with any step after it
     - Passes

Unit tests
==========

Every unit has a testbench of its own under ``dv/unit/``, each with a checker
written from the interface specification. The router, the arbiter and the Kalman
fitter have the largest ones. Each generated engine array also has unit-pulse
traces at one, two and full size: a single stub, grant, candidate or track is
driven into one instance, and in every cycle only that instance may respond, at
the cycle the specification gives.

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
     - 40 events, every write, count and truncation report against a closed-form router
   * - Stub memories
     - ``stubmem``, ``stubmem_n1``, ``stubmem_n2``
     - Pulses at 64, 1 and 2 memories through both streams
   * - Seeding engines
     - ``seed``, ``seed_types``, ``seed_pulse_1x1``, ``_1x2``, ``_2x1``, ``_8x2``
     - 64 events at full size with the deadline, range edges and cuts at their limits, and 48 events of seed types 0 to 7
   * - Projection and match
     - ``arb``, ``arb_sat``, ``arb_n2``, ``arb_t11``, ``arb_swap``, ``match``, ``match_n1``, ``match_n2``, ``match_n16``, ``cand_buf``
     - Grant sequence against the closed-form loop and the reference model over 400 to 1,000 events, bank swaps that lower a weight below the carried credit (``arb_swap``, two match engines), 400 match events with every corner reached. ``cand_buf`` writes two rows of one region in one cycle (a pass pair of one seed type, then the last pass of type 0 with the first of type 1 while the first queued row waits, then two rows of another region while the first drains), and then 300 events of the rows of all eight regions, zero to two a cycle, in random order or grouped by region so that the queue fills, while every region reads the other page at random positions, out of range ones included
   * - Admission and duplicate removal
     - ``admit``, ``dup``, ``dupr_n1``, ``dupr_n2``, ``dupr_n8``
     - Guests, merges, quotas, ties and chains of removals
   * - Kalman fitter
     - ``kf``, ``kf_n1``, ``kf_n2``, ``kf_n8``
     - 576 slots against a sequential implementation of the fit arithmetic, with saturation, table edges and interleaved banks. Directed slots take one update in L6 at the pT cut, the largest ``rinv`` and ``tanl`` (``p1`` and ``p2`` saturate), six-stub fits of low-pT helices with stubs on the exact circle, and a first update with ``det = 1``
   * - Output formatter
     - ``format``, ``format_n1``, ``format_n2``, ``format_n8``
     - Ranking, caps, emission at E + 8 and the drop rule under long backpressure
   * - Constants and control
     - ``ctrl_apb``, ``ctrl_seq``, ``ctrl_swap``
     - Every register, alignment and loss, strobe cycles, swaps and refused swaps, and a run bit set, cleared and set again back to back with a header majority in every cycle
   * - Monitor and readout
     - ``monitor``
     - Counters, saturation, clear, readout records under long backpressure
   * - Reference model
     - ``model``
     - 173 checks against hand-worked values, and the prediction of fit step 2 against the exact circle for ``|a| <= 0.31``

Regression runs
===============

``make test`` builds every unit testbench and the top-level testbench once, and
runs each folder of ``dv/unit``, each test of ``dv/tb/tests.txt`` and the three
quick measurements on seeds 1 and 2. ``make seeds`` runs the same list on seeds 1
to 10 and is not part of CI. ``SEEDS`` overrides the list of either target, and
``make unit-<name> SEED=<n>`` runs one unit test on one seed.

The seed is passed as ``+verilator+seed+<n>`` and ``+SEED=<n>``. It sets the
random initial value of every register and variable, and it seeds the stimulus
of the top-level testbench. The unit testbenches that draw their stimulus from a
seed parameter or from a generator of their own keep the same stimulus on every
seed, so for them a second seed changes only the initial values.

A run passes when the simulation exits with 0 and prints a line starting with
``PASS``. A failed build, a crash, a run without that line and a run stopped after
``RUN_TIMEOUT`` (1,800 s) fail, and every failure is reported with its seed. A
failure listed in ``dv/known_failures.txt`` is reported as known and does not fail
the run. A row there names a test for every seed, or one seed of a test
(``unit-match.seed3``). The builds and runs are scheduled by ``make`` from
``dv/run_tests.mk``, with as many jobs as the machine has cores unless
``PARALLEL`` is set, and every run leaves its log and a status line in
``build/results``.

``make ci`` runs ``make lint``, ``make elab`` and ``make formal`` one after the
other beside ``make test`` and ``make mutants``, to fill the cores that the last
jobs of each step leave idle. It ends with the line ``N passed, M failed``. A
missing tool, a step without its total line, a crash and a step stopped after
``STEP_TIMEOUT`` (3,600 s) count as failed, and the time of each step is printed
after its results.

.. list-table:: Run of ``.ci/run`` (``make ci``) at commit ``9492e44`` on a fresh clone with an empty HOME, two cores of an eight-core machine (``taskset -c 0,1``)
   :header-rows: 1

   * - Step
     - Time (s)
     - Result
   * - Lint
     - 28
     - Passed
   * - Elaboration
     - 100
     - Passed
   * - Formal proofs
     - 138
     - 6 passed
   * - Tests, seeds 1 and 2
     - 1,336
     - 180 passed, the 2 runs of ``meas-efficiency`` failed as a known issue
   * - Mutants
     - 476
     - 42 killed, 10 proved equivalent, 2 waived, 5 known survivors
   * - Total
     - 1,812
     - 242 passed, 0 failed

Lint, elaboration and the proofs ran beside the tests, so the total is the sum of
the tests and the mutants. A layout and a synthesis run used the other cores during
the run, and they share the two cores of the run as well, because they are not bound
to cores. An earlier run of commit ``906ab7d``, with 35 top-level tests and 37
mutant rows, took 1,410 s on two cores.

Measured results
================

Every figure below was measured on the prompt build with the default constant
set, from random initial state and with assertions enabled. Figures in cycles do
not depend on the machine.

.. list-table::
   :header-rows: 1

   * - Item
     - Value
     - Conditions
     - Measured by
   * - Latency of the first word
     - 1,024 cycles for every event
     - TREADY held high, events with and without tracks, empty events, full links, link errors
     - ``make tb-smoke``, ``tb-random``, ``tb-empty_between_full``, ``tb-full_links``, ``tb-crc_last_word``, ``tb-link_errors``
   * - Agreement with the reference model
     - Every header, track word, readout record and counter equal
     - All top-level tests that pass
     - ``make test``
   * - Backpressure on the track stream
     - 11 of 48 events dropped by the page rule, all as the rule predicts, and no word altered
     - Random and long TREADY low periods
     - ``make tb-backpressure``
   * - Backpressure on the readout stream
     - 28 of 60 records dropped and counted, track stream equal to the model
     - Readout TREADY held low for long periods
     - ``make tb-readout_backpressure``
   * - Arbiter shares under saturation
     - Each seed type's share of grants equals its weight to four decimals
     - 1,000 saturated events, unequal weights
     - ``make unit-arb_sat``
   * - Tracklet pipeline layout
     - Routed without DRC or antenna violations. Worst setup slack 534.8 ps at the slow corner, worst hold slack 9.9 ps at the fast corner
     - ``gct_seed_calc`` alone, ASAP7, both corners, commit ``168e2df2c9c5``
     - ``make -C syn pnr UNIT=gct_seed_calc``
   * - Efficiency
     - 95.3 % ± 0.2 % (7,542 of 7,914 tracks in acceptance). Target at least 98 %, missed
     - 1,000 events of 8 prompt tracks each, pile-up filling every memory to 20 of its 32 entries, seed 21
     - ``make measure`` (``meas-efficiency``)
   * - Fit accuracy of ``rinv``
     - RMS 0.179 against 0.177 for the double-precision fit (10\ :sup:`-3` m\ :sup:`-1`), ratio 1.010. Target at most 1.05, met
     - 500 events of 8 prompt tracks each without pile-up, 3,957 matched tracks, seed 22
     - ``make measure`` (``meas-fit``)
   * - Fit accuracy of ``phi0``
     - RMS 0.0688 against 0.0679 mrad, ratio 1.014. Target at most 1.05, met
     - The same 3,957 tracks
     - ``make measure`` (``meas-fit``)
   * - Fit accuracy of ``tanl``
     - RMS 2.223 against 2.223 (10\ :sup:`-3`), ratio 1.000. Target at most 1.05, met
     - The same 3,957 tracks
     - ``make measure`` (``meas-fit``)
   * - Fit accuracy of ``z0``
     - RMS 0.846 against 0.846 mm, ratio 1.000. Target at most 1.05, met
     - The same 3,957 tracks
     - ``make measure`` (``meas-fit``)
   * - Isolation from a flooded region
     - No bit of the 5,276 tracks of the other regions changed. Target met
     - 200 events of 8 prompt tracks each, pile-up filling every memory to 10 of its 32 entries, region 2 flooded with 128 copies in each of its memories, seed 23
     - ``make measure`` (``meas-isolation``)
   * - Isolation from a flooded seed type
     - No bit of the 5,311 tracks of the other regions changed. Target met
     - The same events, with 128 copies in each of the minus-half L1 and L2 memories of region 5 (seed type 0)
     - ``make measure`` (``meas-isolation``)
   * - Isolation from a failing link
     - Every word and counter equal to those of a run with the link sending empty frames, the link's error bit masked. The bit is set and the counter of the cause rises by one in every event. 9 of 9 tests pass
     - 200 events of 8 prompt tracks each, pile-up filling every memory to 10 of its 32 entries, links 0, 1 and 2 failing on their tag, CRC or framing in every event, seed 1
     - ``make bad-link-long``

The bench writes every header and track word it accepts to a file when it is
given ``+TRACKS=<file>``, and ``dv/gen/measure.py`` compares these words with the
truth written by the event generator. The prompt tracks are generated with pT
between 2 and 50 GeV, η between -1.2 and 1.2 and z0 drawn with a standard
deviation of 50 mm. Pile-up is added until every memory is offered the given number of copies,
prompt tracks included, and no memory is offered more.

A generated track is in acceptance when its pT is at least 2 GeV, η lies between
-1.2 and 1.2 and z0 between -150 and 150 mm. Its L1 and L2 stubs must have copies in the same
half of its L1 home region, because seed types 0 and 1 pair L1 and L2 in one half
only, and at least two of its L3 to L6 stubs must have a copy in that region. A
fitted track is matched to a generated one when ``rinv``, ``phi0``, ``tanl`` and
``z0`` differ by less than 0.04 m\ :sup:`-1`, 5 mrad, 0.02 and 5 mm.

Fit accuracy compares the RMS of each parameter against the generated value with
that of a double-precision fit of the same stubs, which takes the layers of the
track's hit mask and the exact helix. The RMS of the chip's parameters against
that fit itself is 0.027 (10\ :sup:`-3` m\ :sup:`-1`), 0.0119 mrad, 0.050
(10\ :sup:`-3`) and 0.019 mm. The ratios below and above 5 GeV are 0.995 and
1.012 for ``rinv`` and 1.000 and 1.015 for ``phi0``. The default measurement
variances follow the strip resolution of each layer, and the initial covariance
is eight times the seed resolution. The causes of the remaining excess are
given in the fit accuracy split below.

The region flood adds 1,024 stubs to every event, so the isolation events are
filled to 10 of 32 entries to leave room for it on the links. The flooded
tracks start at least one edge band inside the region, and a stub with a copy
in another region is left out. Each flood sets both router truncation flags and
the seeding flag in every event, and the region flood also sets the fit and output
flags in 193 of the 200 events. Isolation compares the track words of the other
regions with those of the same events run without the flood.

The quick forms of these checks run 4 events each with ``make meas-efficiency``,
``make meas-fit`` and ``make meas-isolation``. ``make measure`` runs the sizes
above and takes about 50 minutes. Every figure was measured with the rounding
steps 2 and 11 of the fit arithmetic, the fit figures on the design that
introduced them and the efficiency and isolation figures on the design after
it. Later changes of the arbiter issue logic, the candidate buffer read word and
the match engine keep the words at the ports, which the model comparison of every
top-level test checks, and the measurements were not repeated after them.
Fairness is measured at the arbiter alone (``unit-arb_sat``).

Fit accuracy split
==================

The fit accuracy is split into its causes by ``dv/gen/fit_split.py`` without the
chip. It takes the events of ``meas-fit`` at full size (500 events, seed 22),
seeds every track in acceptance from its own L1 and L2 stubs with the tracklet
arithmetic, and fits the same seed and the same stored stubs in several ways.
The stubs are those of the track's own layers that the seed's region stores.
Every ratio is the RMS of a fit against the generated value over that of the
least-squares helix fit used by ``meas-fit``. Every figure of this section is
measured by ``make fit-split``, which takes about two minutes.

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
     - The bit-true fit without the rounding terms of steps 2 and 11, which is the arithmetic of the fitter before they were added. It gives the ratios of 1.056 and 1.146 that ``meas-fit`` measured on that fitter. The truncating rows with one group in double precision and with only step 11 truncating follow the same rule
   * - Double precision, initial covariance times 1024
     - The double-precision fit with a prior that carries almost no weight
   * - Double precision, exact slopes
     - The double-precision fit with the slopes of the exact circle in steps 3 and 4, which include the slope of ``z`` in ``rinv``
   * - Double precision, strip variances
     - The double-precision fit with the azimuth variances of the least-squares fit, which leave out the stub word LSB

The split measures the algorithm first, as the double-precision fit against least
squares, and then the arithmetic, as the bit-true fit against the double-precision
one with one step group at a time. A fit with a fifth parameter (``d0`` in the
displaced build) adds its entry to the state, covariance and gain groups, and the
split gives it a table of its own in the same form.

.. list-table:: ``rinv``, RMS against the generated value over that of least squares
   :header-rows: 1

   * - Fit
     - 2 to 3 GeV
     - 3 to 5 GeV
     - 5 to 10 GeV
     - 10 to 50 GeV
     - All
   * - Tracks
     - 73
     - 172
     - 383
     - 3,329
     - 3,957
   * - Least squares, RMS (10\ :sup:`-3` m\ :sup:`-1`)
     - 0.2076
     - 0.2144
     - 0.1675
     - 0.1751
     - 0.1769
   * - Kalman fit in double precision
     - 1.013
     - 1.004
     - 0.998
     - 0.998
     - 0.999
   * - Bit-true
     - 0.995
     - 0.995
     - 1.010
     - 1.012
     - 1.010
   * - Bit-true, prediction in double precision
     - 1.005
     - 1.003
     - 1.012
     - 1.008
     - 1.008
   * - Bit-true, covariance in double precision
     - 0.988
     - 0.991
     - 1.001
     - 1.011
     - 1.009
   * - Bit-true, reciprocal in double precision
     - 0.993
     - 0.998
     - 1.006
     - 1.010
     - 1.008
   * - Bit-true, gain in double precision
     - 1.012
     - 1.009
     - 1.023
     - 1.008
     - 1.009
   * - Bit-true, state in double precision
     - 0.987
     - 1.003
     - 1.003
     - 1.004
     - 1.004
   * - Truncating, bit-true
     - 0.998
     - 1.052
     - 1.104
     - 1.053
     - 1.056
   * - Truncating, prediction in double precision
     - 1.004
     - 1.049
     - 1.107
     - 1.056
     - 1.059
   * - Truncating, state in double precision
     - 1.007
     - 1.011
     - 1.010
     - 1.005
     - 1.006
   * - Truncating in step 11 only
     - 0.979
     - 1.048
     - 1.103
     - 1.053
     - 1.055
   * - Double precision, initial covariance times 1024
     - 1.012
     - 1.003
     - 0.997
     - 0.998
     - 0.999
   * - Double precision, exact slopes
     - 1.000
     - 1.003
     - 0.997
     - 0.998
     - 0.999
   * - Double precision, strip variances
     - 1.017
     - 1.002
     - 1.001
     - 1.000
     - 1.001

.. list-table:: ``phi0``, RMS against the generated value over that of least squares
   :header-rows: 1

   * - Fit
     - 2 to 3 GeV
     - 3 to 5 GeV
     - 5 to 10 GeV
     - 10 to 50 GeV
     - All
   * - Tracks
     - 73
     - 172
     - 383
     - 3,329
     - 3,957
   * - Least squares, RMS (mrad)
     - 0.07356
     - 0.0784
     - 0.064
     - 0.06757
     - 0.06786
   * - Kalman fit in double precision
     - 1.016
     - 1.004
     - 0.998
     - 0.999
     - 0.999
   * - Bit-true
     - 1.010
     - 0.996
     - 1.012
     - 1.015
     - 1.014
   * - Bit-true, prediction in double precision
     - 1.002
     - 1.017
     - 1.025
     - 1.014
     - 1.015
   * - Bit-true, covariance in double precision
     - 0.993
     - 0.992
     - 0.997
     - 1.014
     - 1.011
   * - Bit-true, reciprocal in double precision
     - 1.006
     - 0.998
     - 1.012
     - 1.012
     - 1.011
   * - Bit-true, gain in double precision
     - 1.020
     - 1.008
     - 1.024
     - 1.010
     - 1.011
   * - Bit-true, state in double precision
     - 0.994
     - 1.000
     - 1.002
     - 1.003
     - 1.003
   * - Truncating, bit-true
     - 1.064
     - 1.142
     - 1.215
     - 1.141
     - 1.146
   * - Truncating, prediction in double precision
     - 1.059
     - 1.114
     - 1.181
     - 1.115
     - 1.120
   * - Truncating, state in double precision
     - 1.000
     - 1.017
     - 1.025
     - 1.011
     - 1.012
   * - Truncating in step 11 only
     - 1.003
     - 1.107
     - 1.162
     - 1.099
     - 1.103
   * - Double precision, initial covariance times 1024
     - 1.015
     - 1.004
     - 0.997
     - 0.999
     - 0.999
   * - Double precision, exact slopes
     - 1.003
     - 1.001
     - 0.997
     - 0.999
     - 0.999
   * - Double precision, strip variances
     - 1.015
     - 1.004
     - 1.001
     - 1.000
     - 1.001

.. list-table:: ``tanl``, RMS against the generated value over that of least squares
   :header-rows: 1

   * - Fit
     - 2 to 3 GeV
     - 3 to 5 GeV
     - 5 to 10 GeV
     - 10 to 50 GeV
     - All
   * - Tracks
     - 73
     - 172
     - 383
     - 3,329
     - 3,957
   * - Least squares, RMS (10\ :sup:`-3`)
     - 2.256
     - 2.152
     - 2.101
     - 2.239
     - 2.223
   * - Kalman fit in double precision
     - 1.000
     - 0.999
     - 1.000
     - 1.000
     - 1.000
   * - Bit-true
     - 1.003
     - 0.999
     - 1.001
     - 1.000
     - 1.000
   * - Bit-true, prediction in double precision
     - 1.005
     - 1.001
     - 1.001
     - 1.000
     - 1.001
   * - Bit-true, covariance in double precision
     - 1.003
     - 0.999
     - 1.001
     - 1.000
     - 1.000
   * - Bit-true, reciprocal in double precision
     - 1.003
     - 0.999
     - 1.001
     - 1.000
     - 1.000
   * - Bit-true, gain in double precision
     - 0.997
     - 0.998
     - 1.001
     - 1.000
     - 1.000
   * - Bit-true, state in double precision
     - 1.001
     - 1.001
     - 1.000
     - 1.000
     - 1.000
   * - Truncating, bit-true
     - 1.005
     - 1.001
     - 1.004
     - 1.001
     - 1.001
   * - Truncating, prediction in double precision
     - 1.002
     - 1.002
     - 1.003
     - 1.001
     - 1.001
   * - Truncating, state in double precision
     - 1.004
     - 0.998
     - 1.001
     - 1.000
     - 1.000
   * - Truncating in step 11 only
     - 1.004
     - 1.001
     - 1.002
     - 1.000
     - 1.001
   * - Double precision, initial covariance times 1024
     - 1.003
     - 1.000
     - 1.000
     - 1.000
     - 1.000
   * - Double precision, exact slopes
     - 0.998
     - 0.999
     - 1.000
     - 1.000
     - 1.000
   * - Double precision, strip variances
     - 1.000
     - 0.999
     - 1.000
     - 1.000
     - 1.000

.. list-table:: ``z0``, RMS against the generated value over that of least squares
   :header-rows: 1

   * - Fit
     - 2 to 3 GeV
     - 3 to 5 GeV
     - 5 to 10 GeV
     - 10 to 50 GeV
     - All
   * - Tracks
     - 73
     - 172
     - 383
     - 3,329
     - 3,957
   * - Least squares, RMS (mm)
     - 0.8576
     - 0.8043
     - 0.8142
     - 0.8512
     - 0.8458
   * - Kalman fit in double precision
     - 0.999
     - 0.999
     - 1.000
     - 1.000
     - 1.000
   * - Bit-true
     - 1.000
     - 0.997
     - 1.001
     - 1.000
     - 1.000
   * - Bit-true, prediction in double precision
     - 1.002
     - 1.000
     - 1.001
     - 1.000
     - 1.000
   * - Bit-true, covariance in double precision
     - 1.001
     - 0.997
     - 1.001
     - 1.000
     - 1.000
   * - Bit-true, reciprocal in double precision
     - 1.000
     - 0.997
     - 1.001
     - 1.000
     - 1.000
   * - Bit-true, gain in double precision
     - 1.002
     - 0.997
     - 1.001
     - 1.000
     - 1.000
   * - Bit-true, state in double precision
     - 1.001
     - 1.000
     - 1.000
     - 1.000
     - 1.000
   * - Truncating, bit-true
     - 1.017
     - 1.006
     - 1.000
     - 1.003
     - 1.003
   * - Truncating, prediction in double precision
     - 1.013
     - 1.005
     - 1.002
     - 1.010
     - 1.009
   * - Truncating, state in double precision
     - 1.001
     - 0.998
     - 1.001
     - 1.000
     - 1.000
   * - Truncating in step 11 only
     - 1.016
     - 1.007
     - 0.999
     - 1.006
     - 1.006
   * - Double precision, initial covariance times 1024
     - 1.001
     - 1.000
     - 1.000
     - 1.000
     - 1.000
   * - Double precision, exact slopes
     - 0.998
     - 0.999
     - 1.000
     - 1.000
     - 1.000
   * - Double precision, strip variances
     - 0.999
     - 0.999
     - 1.000
     - 1.000
     - 1.000

The algorithm is within 1.6 % of least squares in every bin and within 0.1 %
overall. Its small excess below 3 GeV disappears with the exact slopes, and
neither the prior nor the variances change it.

The arithmetic carried the whole excess of the truncating fit, and step 11 almost
all of it. With step 11 in double precision the truncating fit falls from 1.056
to 1.006 for ``rinv`` and from 1.146 to 1.012 for ``phi0``, while the prediction
in double precision moves it by 0.003 and 0.026. The truncating shift of step 11
lowers every parameter by half an LSB per update on average, and the six updates
left the fitted ``rinv`` 4.4 LSB and ``phi0`` 2.9 LSB below the least-squares
fit. The least-squares resolution is about 15 LSB of ``rinv`` and 5.7 LSB of
``phi0``, so the offset of ``phi0`` alone raises its RMS by about 12 %. The
truncation of ``a`` in step 2 adds a further 0.04 to ``phi0``.

Steps 2 and 11 now round to nearest, which leaves offsets below 0.1 LSB and
ratios of 1.010 for ``rinv`` and 1.014 for ``phi0``. The remaining excess is the
18-bit state, because the fit with step 11 in double precision is within 0.5 %
of the algorithm. In double precision, the covariance, reciprocal and gain steps
each change a ratio by less than 0.02 in any bin and by at most 0.003 overall.

``make fit-split CHIP=build/meas/full/fit.trk`` also compares the bit-true fit
with the chip's track words of a ``meas-fit`` run at full size, for the tracks
whose hit mask and region equal those of the rebuilt candidate. The bit-true fit
equals the chip for all 3,957 tracks of the run above.

Parameter ranges
================

.. list-table::
   :header-rows: 1

   * - Parameter
     - Values simulated
     - Values elaborated by Yosys
     - Values synthesized and timed
   * - Links (``NumLinks``)
     - 1, 2, 24
     - 24
     - 24
   * - Memories (``NumMems``)
     - 1, 2, 64
     - 64
     - 1 (unit), 64 (router)
   * - Regions and seed types of the seeding array
     - 1x1, 1x2, 2x1, 8x2, 1x8
     - 2x2 (unit), 8x2 (top level)
     - 1x1
   * - Match engines
     - 1, 2, 16
     - 16
     - 1 (unit), 16 (arbiter)
   * - Regions of the match unit
     - 8
     - 2 (unit), 8 (top level)
     - 8
   * - Kalman lanes
     - 1, 2, 8
     - 2 (unit), 8 (top level)
     - 1
   * - Regions of admission and duplicate removal, lanes of the formatter
     - 1, 2, 8
     - 8
     - 8
   * - Seed types of the arbiter
     - 2, 11
     - 2
     - 2, 8, 11

``make elab`` checks each unit alone, the seeding, match and fitter units at two
instances of their arrays, and then the top level with its own connections. A
check of the whole flattened design was stopped at 9.5 GB of memory before it
finished, so it is not part of the flow. Combinational loops across unit
boundaries are found by Verilator, which flattens the whole design in
``make lint`` and reports any loop.

Synthesis and timing
====================

Every unit of the prompt build is synthesized alone for ASAP7 and timed at the
slow corner by ``syn/timing.sh``. The unit is read from ``rtl/gct_prompt.f`` as
the top module with ``GCT_ASAP7_MACROS`` defined, so every RAM of more than 4,096
bits is built from ``fakeregfile_64x64`` macros. Yosys flattens the unit, builds
multipliers as Booth arrays and maps it with ABC onto the RVT cells of the SS
libraries (0.63 V, 100 °C) against the 2,222 ps cycle, without the cells that the
layout flow does not use. OpenROAD then buffers every net to at most 16 loads
(``repair_design -pre_placement``), and its OpenSTA checks setup against
``syn/constraints.sdc``. The clock is ideal, wires carry no load and the recovery
checks of the asynchronous reset pins are left out, so only data pins are timed and
the figures hold before placement only.

Where the whole unit would take too long to synthesize, it is built at a reduced
size from its own parameters. The seeding unit is built with one engine, the match unit
with one engine for its eight regions, the fitter with one lane and the stub
memories with one memory, each with its array logic. The arbiter is built at 2, 8
and 11 seed types (16, 64 and 88 requesters).

.. list-table::
   :header-rows: 1

   * - Unit
     - Parameters
     - Cells
     - Flops
     - Macros
     - Area (µm²)
     - Worst slack (ps)
     - Measured by
   * - Link unpacker (``gct_unpack``)
     - Full size
     - 106,869
     - 19,326
     - 72
     - 33,851
     - 352
     - ``make -C syn timing-gct_unpack``
   * - Stub router (``gct_router``)
     - Full size
     - 750,317
     - 40,696
     - 0
     - 77,246
     - 1,025
     - ``make -C syn timing-gct_router``
   * - Stub memories (``gct_stubmem``)
     - ``NumMems`` = 1
     - 53,480
     - 8,360
     - 0
     - 7,183
     - 1,161
     - ``make -C syn timing-gct_stubmem``
   * - Seeding (``gct_seed``)
     - ``NumRegions`` = 1, ``NumTypes`` = 1
     - 70,490
     - 8,322
     - 0
     - 9,049
     - 456
     - ``make -C syn timing-gct_seed``
   * - Projection and match (``gct_match``)
     - ``NumMatchEngines`` = 1
     - 218,035
     - 17,019
     - 312
     - 52,247
     - 597
     - ``make -C syn timing-gct_match``
   * - Match arbiter (``gct_match_arb``)
     - ``NumTypes`` = 2 (16 requesters)
     - 22,505
     - 1,895
     - 0
     - 2,793
     - 656
     - ``make -C syn timing-gct_match_arb``
   * - Match arbiter (``gct_match_arb``)
     - ``NumTypes`` = 8 (64 requesters)
     - 103,404
     - 7,840
     - 0
     - 12,639
     - 479
     - ``make -C syn timing-gct_match_arb_t8``
   * - Match arbiter (``gct_match_arb``)
     - ``NumTypes`` = 11 (88 requesters)
     - 142,711
     - 10,743
     - 0
     - 17,450
     - 590
     - ``make -C syn timing-gct_match_arb_t11``
   * - Admission and duplicate removal (``gct_dupr``)
     - Full size
     - 151,706
     - 30,573
     - 0
     - 23,790
     - 1,117
     - ``make -C syn timing-gct_dupr``
   * - Kalman fitter (``gct_kf``)
     - ``NumLanes`` = 1
     - 259,881
     - 20,946
     - 16
     - 37,279
     - 454
     - ``make -C syn timing-gct_kf``
   * - Output formatter (``gct_format``)
     - Full size
     - 206,311
     - 35,324
     - 18
     - 33,076
     - 869
     - ``make -C syn timing-gct_format``
   * - Control and constants (``gct_ctrl``)
     - Full size
     - 210,657
     - 33,913
     - 0
     - 27,354
     - 215
     - ``make -C syn timing-gct_ctrl``
   * - Monitor and readout (``gct_monitor``)
     - Full size
     - 101,301
     - 13,967
     - 0
     - 13,589
     - 753
     - ``make -C syn timing-gct_monitor``

Every unit meets 450 MHz at the slow corner before placement, the arbiter at all
three sizes included. The arbiter rows were measured after its issue logic was
rebuilt on ranks computed once per event (architecture manual, section "Match
arbiter"). The earlier issue loop over a token vector met 450 MHz at 16 and 64
requesters but missed by 46 ps at 88, on a path from the token vector through the
first-token search and the reduction of the one-hot position to a pass number.
Every row was measured again at commit ``b2f4540``, after the unit outputs were
registered, with ``make -C syn -j2 timing-all``. Before that change the link
unpacker had 411 ps and the control unit 210 ps. With one match engine every
candidate write comes on port 0, so synthesis removes the candidate queue, and the
buffer alone at full size has 815 ps of slack in 48,947 µm² (``make -C syn timing
UNIT=gct_cand_buf``, measured before this run).

Cells and area are those of the mapped netlist before buffering. ``make -C syn
timing-<unit>`` writes the reports of one row into ``build/timing/<unit>``, and
``make -C syn timing-all`` runs every row and collects the summaries. A run fails
when a report is missing or one of its figures cannot be read. ``make -C syn timing
UNIT=<module> PARAMS="-G <name>=<value>"`` times any other module or size.

Full design
-----------

``make synth`` synthesizes the prompt build at full size, one distinct module at a
time (``syn/synth_top.sh``). With ``--keep-hierarchy``, read_slang elaborates one
module for every instance and names it after the instance path, whether or not the
instances differ, so the design reads as 1,223 modules. ``syn/distinct.py`` merges
the modules whose bodies are the same once the automatic names are numbered in
order of use and every submodule is named by its class. 69 distinct modules remain
besides the two register file macros, and ``build/synth/modules.tsv`` lists each
with its instance count and first instance. Elements of a generate array stay apart
only where a parameter changes the body. The seeding engines form two classes by
``SeedType``, ``gct_ram_1r1w`` has nine classes (one a shape), ``gct_kf_delay`` ten
and ``gct_monitor_sum`` five. The 64 router memories, 64 stub memory cells, 512 stub
memory banks, 256 match lanes, 16 match engines, 16 tracklet pipelines and 8 Kalman
lanes are one class each.

Each class is mapped alone by the steps of the unit runs, with its submodules as
black boxes. The design was read in 11 s with 871 MB, and no class took more than
3,232 MB to map (``gct_seed``). Multiplying each class by its instances gives the
whole design and its units:

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Macros
     - Area (µm²)
   * - Link unpacker (``gct_unpack``)
     - 112,684
     - 18,310
     - 72
     - 34,254
   * - Stub router (``gct_router``)
     - 905,368
     - 40,696
     - 0
     - 90,968
   * - Stub memories (``gct_stubmem``)
     - 5,370,603
     - 1,032,988
     - 0
     - 751,309
   * - Seeding (``gct_seed``)
     - 1,120,037
     - 122,885
     - 0
     - 143,432
   * - Projection and match (``gct_match``)
     - 2,179,650
     - 139,776
     - 312
     - 291,698
   * - Admission and duplicate removal (``gct_dupr``)
     - 176,322
     - 30,673
     - 0
     - 25,871
   * - Kalman fitter (``gct_kf``)
     - 2,100,312
     - 171,600
     - 128
     - 301,929
   * - Output formatter (``gct_format``)
     - 236,649
     - 40,609
     - 18
     - 36,471
   * - Control and constants (``gct_ctrl``)
     - 214,664
     - 33,862
     - 0
     - 27,894
   * - Monitor and readout (``gct_monitor``)
     - 102,220
     - 13,927
     - 0
     - 13,687
   * - Whole design (``gct_top``)
     - 12,518,514
     - 1,645,328
     - 530
     - 1,717,515

The figures are from ``make synth`` on the RTL of commit ``a6e3bfd``, before
buffering, and the whole design also holds the two flops of the reset synchronizer.
The stub memories are 43 % of the cells and 44 % of the area. Their 512 banks are
flops by design, 10,464 cells each.

Each class is then timed in OpenROAD at the slow corner with its submodules replaced
by the timing models that their own runs wrote (``write_timing_model``), and writes
its own model in turn. The classes are therefore timed level by level from the
leaves, and the top level is linked from the models of the ten units and the reset
synchronizer. A model carries the setup times of its inputs, its clock-to-output
delays and its combinational arcs. OpenROAD needs a LEF macro to link an instance,
so ``syn/lef_stub.py`` writes one with the model's pins, in a file named after the
module because OpenROAD drops a second LEF library of the same name. Every run
buffers its fanout with ``repair_design`` before it is timed, and is timed against
the port delays of ``syn/constraints.sdc``. Below a unit these delays stand for a
neighbour that may not be registered, so the run of the module above decides.

Input delays are set only on the input ports that reach a timing arc. OpenSTA makes
a tag for every input delay and leaves the delay out of the tag's hash, so the tags
of one clock share a hash bucket and each arrival search takes time quadratic in
their number. A profile of the router run showed 74 % of the time in ``Tag::cmp``
and ``ClkInfo::cmp``, and with all 32,596 constant bank inputs delayed the run had
not ended after 31 minutes. Most of these inputs drive nothing, or only a model pin
without an arc where the submodule leaves the field unused, and such a port starts
no path. Of the router's 34,213 inputs, 1,344 are timed. The timed inputs are
spread over virtual clocks of the waveform of ``clk``, 256 ports to a clock, so
that their tags fall in separate buckets. The clocks are ideal, so the reference
pin of the constraints would add no latency and is left out. The list of inputs is
made before the constraints are read, because ``repair_design`` crashed (signal 11)
after ``unset_input_delay``. Both steps leave the figures unchanged. With all 38,341
inputs delayed, ``gct_dupr`` gave the same worst, input, output and register slacks
as with its 4,643 live inputs, in 15 min 9 s instead of 1 min 43 s, and
``gct_dup_row`` gave the same figures with one clock (2 min 8 s) and with 40 (34 s).
For ``gct_link_lane`` the run with the model of its buffer gave the same worst slack
(138.1 ps) as a run with the buffer's netlist. For ``gct_match_engine`` a run with
the netlists of its 16 lanes gave the same worst, input and output slacks as the run
with their models (814.7, 814.7 and 977.8 ps), and 1,269.2 ps between registers
where the models give 1,278.2 ps.

A run sees the register-to-register paths below it only through the models. Each
run therefore also reports its slack between registers, with both port delays made
harmless, and the slack of a unit is the lower of its own worst slack and the slack
between registers of every class below it. Every class was timed:

.. list-table::
   :header-rows: 1

   * - Unit
     - Worst slack of the unit's run (ps)
     - Worst slack with the classes below (ps)
     - Timing run of the unit
   * - Link unpacker (``gct_unpack``)
     - 619.0
     - 619.0
     - 8 s, 355 MB
   * - Stub router (``gct_router``)
     - 1,025.4
     - 1,025.4
     - 2 min 21 s, 619 MB
   * - Stub memories (``gct_stubmem``)
     - 1,112.8
     - 1,112.8
     - 1 min 8 s, 593 MB
   * - Seeding (``gct_seed``)
     - 489.9
     - 489.9
     - 4 min 21 s, 2,696 MB
   * - Projection and match (``gct_match``)
     - 750.7
     - 652.2
     - 2 min 19 s, 646 MB
   * - Admission and duplicate removal (``gct_dupr``)
     - 1,188.8
     - 1,188.8
     - 1 min 46 s, 540 MB
   * - Kalman fitter (``gct_kf``)
     - 1,156.1
     - 465.4
     - 1 min 54 s, 928 MB
   * - Output formatter (``gct_format``)
     - 864.3
     - 864.3
     - 1 min 4 s, 385 MB
   * - Control and constants (``gct_ctrl``)
     - 155.9
     - 155.9
     - 10 s, 548 MB
   * - Monitor and readout (``gct_monitor``)
     - 773.3
     - 773.3
     - 2 s, 238 MB
   * - Whole design (``gct_top``)
     - 155.9
     - 155.9
     - 27 s, 1,415 MB

No unit run and no run of the top level has a failing endpoint. The worst figure of
the whole design is the APB response of the top level, from ``paddr_i`` through the
control unit to ``pslverr_o``, which is combinational by design and is charged with
both port delays of the constraints. Between registers the top level has 615.8 ps,
and no class has less than 465.4 ps (``gct_kf_predict``). The worst figures below
the units are those of modules whose inputs are not registered, where the port
delays are pessimistic: ``gct_kf_predict`` has -39.3 ps (5 endpoints) and
``gct_kf_update`` the same path (2 endpoints), an input that passes through 1.5 ns
of logic before its first register, and ``gct_link_lane`` 94.3 ps, ``gct_kf_commit``
130.1 ps and ``gct_match_proj`` 174.9 ps. In the Kalman lane, where that input comes
from a register, the path has 526.1 ps. The cross-check from the units' port
figures bounds every path between units at 175.7 ps or more.

The figures are from ``make synth`` on the RTL of commit ``0dd9ec6``, after the
unit outputs were registered, in one run from scratch on the shared machine with
``PARALLEL=2``: 71 classes, mapping 1,231 s summed over the classes with at most
3,252 MB, timing 2,151 s summed with at most 2,696 MB (``gct_seed``). The run passes.
The whole design is 12,530,267 cells, 1,647,131 flops, 530 register files and
1,719,062 µm² before buffering. The first full timing, on commit ``a6e3bfd`` before
the outputs were registered, gave 195.6 ps for the control unit and the whole
design, and a second timing pass from the same netlists gave the same figures for
every class.

The architecture manual (section "Unit interfaces") states that every unit
boundary carries registered signals only, so a path between units would run from
a register to a register over wires. ``syn/boundary.py`` checks this. It follows
every output bit of a unit back through buffers, inverters and submodule ports,
counts it as registered when it reaches a flop, a register file macro or a
constant, and for the other bits names the unit inputs that reach them through
logic. ``make synth`` runs it on the full-size netlists, each written as Yosys JSON
by a run of its own, one unit at a time. On commit ``a6e3bfd``, before the fixes
below, it checked all ten units in 3 min 37 s with 1,154 MB. It found 1,946 output
bits through logic in five units: 1,536 bits of the unpacker's replay stub behind
the row select of its register files, 49 bits of the control unit's monitor
request taken straight from its APB inputs, and the stream outputs and buffer read
requests of the monitor, the formatter and admission and duplicate removal, which
had no unit input behind them.

``make -C syn boundary`` checks every unit without the full synthesis.
``syn/boundary_unit.sh`` reads one unit with its register files as black boxes,
maps it to generic gates and flops with ``synth -flatten -noabc`` and runs
``syn/boundary.py`` on the result. The target fails when a netlist is missing or
any unit output is not registered. Before the fixes below it found, besides the
two faults above, the monitor's interrupt and readout stream, the formatter's
track stream and the fitted-track read requests of the formatter and of duplicate
removal, and the candidate read requests of admission, all driven through logic.
Every output is now registered. The APB response of the control unit
(``prdata_o``, ``pready_o``, ``pslverr_o``) is the one exception that the
architecture manual names, and the check counts it apart. The figures are from
``make -C syn boundary`` (16 min 6 s, at most 1,969 MB):

.. list-table::
   :header-rows: 1

   * - Unit
     - Size built
     - Output bits registered
     - Output bits constant
     - Output bits through logic
     - Peak memory
   * - Link unpacker (``gct_unpack``)
     - Full
     - 1,661
     - 0
     - 0
     - 436 MB
   * - Stub router (``gct_router``)
     - 4 links, 2 regions
     - 4,439
     - 192
     - 0
     - 290 MB
   * - Stub memories (``gct_stubmem``)
     - 2 memories
     - 1,016
     - 0
     - 0
     - 145 MB
   * - Seeding (``gct_seed``)
     - 2 regions
     - 793
     - 0
     - 0
     - 944 MB
   * - Projection and match (``gct_match``)
     - 2 regions, 2 match engines
     - 948
     - 19
     - 0
     - 1,449 MB
   * - Kalman fitter (``gct_kf``)
     - 2 lanes
     - 1,000
     - 0
     - 0
     - 1,923 MB
   * - Admission and duplicate removal (``gct_dupr``)
     - Full
     - 4,171
     - 24
     - 0
     - 586 MB
   * - Output formatter (``gct_format``)
     - Full
     - 274
     - 0
     - 0
     - 460 MB
   * - Control and constants (``gct_ctrl``)
     - Full
     - 33,122
     - 34
     - 34, the APB response
     - 435 MB
   * - Monitor and readout (``gct_monitor``)
     - Full
     - 90
     - 17
     - 0
     - 417 MB

The full router, stub memories, seeding, match and fitter units need more than the
3 GB a run may take here, so they are built with two of each copied part (four
links for the router). The copies are instances of one module, so the copies left
out have the outputs of those built, but an output whose logic depends on the size
itself is seen at the built size only.

The unpacker now registers the replay stub after the row select and reads its link
buffers one cycle earlier, from the next value of the replay position, so the
replay latency (``ReplayLatency``) is unchanged. The control unit registers the
monitor request, so a counter access takes two wait states instead of one, and
registers its interrupt from the next value of the interrupt status, so the
interrupt keeps its timing. The monitor delays its drop interrupt by one cycle.
The readout FIFO and the formatter load their stream outputs from the next head
of their output queues, so the streams keep their timing word for word. The
first version of the readout FIFO still left 64 bits through logic, because Yosys
took its two-word queue for a memory and moved the output register to the read
address. The queue is now a packed array, which Yosys does not infer as a memory.
The read
requests of admission, duplicate removal and the formatter are counted in
registers of their own, and assertions tie them to the phase counters that drove
them before.

``make synth`` fails when a class is not mapped or not timed, when a report is
missing or a figure cannot be read, and when a unit output is not registered. On
commit ``a6e3bfd`` it failed on the unregistered outputs only. ``build/synth/modules.txt`` gives one row a class
(instances, cells of the subtree, own cells, flops, macros and area, worst slack,
total negative slack and failing endpoints, the slack of input-to-register,
register-to-output, input-to-output and register-to-register paths, the worst slack
with the classes below, and the peak memory and time of mapping and timing).
``units.txt``, ``stat.txt``, ``top_timing.txt`` and ``boundary.txt`` give the units,
the totals and the checks. ``REUSE=1`` keeps the elaboration and the netlists,
models and JSON files of an earlier run.

The full-size run found one thing that the unit runs at reduced size hid. The
seed buffers of ``gct_seed`` are one array written by all 16 engines. Yosys was
stopped after 26 minutes in ``opt_mem_priority``, which decides the priority
between the 16 write ports, because the single engine of the unit run has one
port. ``syn/synth_top.sh`` maps this memory to flops straight after elaboration
(``memory_collect`` and ``memory_map``), and ``gct_seed`` then mapped in 2 min 40 s
with 3,232 MB, to 291,213 cells of its own. Writing the buffer as one array per
engine would avoid the workaround.

Netlist checks
--------------

``make gate-test GATE_UNIT=<unit>`` runs one top-level test (``GATE_TEST``,
``smoke`` by default) with the netlist of ``make synth`` in place of the RTL of the
unit and every module below it. ``dv/gate/gate_netlist.sh`` reads the unit's
netlists, replaces every cell by the logic of its Liberty function and writes the
result as assignments, which Verilator builds with less memory than cell instances.
``dv/gate/gate_wrap.py`` puts a module with the unit's RTL ports around it, so the
rest of the RTL connects to it unchanged, and ``dv/gate/fakeregfile.v``
models the register file macros (the models in the PDK have other pins). The bench,
model and flags are those of ``make tb-smoke``. With ``GATE_UNIT=gct_top`` the
whole design is the netlist. The target is not part of ``make ci``.

The smoke test passed on seed 1 with three units as netlists, each equal to the
model word for word as the RTL build is. The figures are from ``make gate-test
GATE_UNIT=<unit>`` with ``JOBS=2`` on the shared machine, on the netlists of a
``make synth`` run on the RTL of commit ``01a37bc``.

.. list-table::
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
     - Pass
   * - Link unpacker (``gct_unpack``)
     - 112,684
     - 15 min 22 s
     - 2,142 MB
     - 49 s
     - Pass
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
     - Not built, a port connection of the netlist held more than the 40,000 tokens a line that Verilator reads. ``gate_netlist.sh`` now breaks such lines, and the rebuild was stopped by the machine running out of memory
   * - Monitor and readout (``gct_monitor``)
     - 102,272
     - Not measured
     - Not measured
     - 11 s
     - Pass. The first build failed because the C++ compiler rejected the stream of a two-dimensional port in the wrapper, and ``gate_wrap.py`` now assigns such ports element by element. The second build was stopped during compilation and finished in a third run, so its time and memory were not measured

The whole design was not built. Between the formatter and unpacker builds the memory grows by
about 5 kB a cell, so its 12.4 million cells would need some 60 GB, and
``--hierarchical`` builds, which would compile each class once, were not tried.
The router, stub memory, seeding, match and fitter units are each larger than
900,000 cells and were not built either.

``make -C syn reset-x UNIT=<unit>`` starts a netlist from X in Icarus with the
PDK's cell models. The bench of ``syn/reset_x.py`` holds reset for four cycles and
then requires the listed control outputs to be known in each of 64 cycles. Inputs
that carry a valid, start or request bit, the configuration inputs and the APB
address are held low, and the ready inputs high. Every other input is left open and
reads as X. The configuration is held because the control unit resets it in the
block, and the APB address because ``pready_o`` depends on it through the counter
window. ``SOURCE=synth`` takes the unit's netlist from ``make synth``, and without
it the routed netlist of the unit's layout is read (``RESET_X_NETLIST`` names
another). The lists of each unit are in ``syn/Makefile``.

The results are below. Those marked synthesized are the full-size netlists of a
``make synth`` run on the RTL of commit ``01a37bc``, the others the routed netlists
of the unit layouts at commit ``01a37bce7c09``.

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
   * - Output formatter (``gct_format``), synthesized
     - ``trk_tvalid_o``, ``trk_tlast_o``, ``rpt_valid_o``
     - Fail, ``trk_tlast_o`` unknown in every cycle
     - ``make -C syn reset-x UNIT=gct_format SOURCE=synth``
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

The formatter drove ``trk_tlast_o`` straight from its stream buffer, which is not
reset, so the flag read X while no word was valid. ``gct_format_emit`` now drives it
low unless ``trk_tvalid_o`` is high, and ``unit-format`` (seeds 1 and 2),
``unit-format_n1``, ``unit-format_n2`` and ``unit-format_n8`` pass with the change.
The same formatter synthesized again with the change (``make -C syn
timing-gct_format``, whose timing was stopped before it ended) passes the check on
all three outputs (``make -C syn reset-x UNIT=gct_format
RESET_X_NETLIST=../build/timing/gct_format/netlist.v``).

The first runs of the unpacker and the control unit left the alignment threshold
and the APB address open, and ``vote_o`` and ``pready_o`` were X. Both depend on
these inputs through logic, so the lists now hold them low. The whole design, the
stub memories, the seeding unit, the match unit and the fitter were not run. Icarus
took 2,788 MB for the 214,664 cells of the control unit, and each of these is larger
than 900,000 cells. Reset of the whole block from X is therefore checked only unit
by unit.

Mutants
=======

The mutant table ``dv/mutants/mutants.tsv`` holds 59 one-line faults, drawn by
``dv/mutants/draw.py`` with ``shuf`` from a fixed random source. The first draw
took 30 rows over the RTL of every unit, 15 in control logic and 15 in data
paths. A second draw (``--seed 2``) added M31 to M37 over the lines of the units
changed since, the arbiter, the fitter's prediction and commit stages, the
tracklet pipeline, the monitor counters, the match unit and the sequencer, four
in control logic and three in data paths.

A third draw (``--seed 3``) added M38 to M49. With ``--since`` a draw takes only
the lines that ``git diff`` shows as changed since the given commit, here the
commit of each unit's last draw. The candidate buffer was rebuilt after the match
unit's draw and got eight rows (``--since dec146f``), three in control logic and
five in data paths, over its region copies, its shared queue and the search of
the queued rows of each region. The formatter's last flag got one control row
(``--since 5131b0c``). The gain, reciprocal, update and commit stages of the
fitter changed after its first draw, and the second draw had taken the
prediction stage only, so three data rows were drawn over them (``--since
5131b0c``), all of which fell in the commit stage. The other lines changed since
a unit's last draw have no row. Those of ``gct_match.sv`` only connect the buffer,
those of ``gct_router.sv`` declare a parameter, and the changed line of
``gct_ram_1r1w.sv`` lies in the register file branch, which is built only for
ASAP7 and never simulated.

A fourth draw (``--seed 4``) added M50 to M59 over the lines changed since commit
``a6e3bfd``, where six units were given registered outputs. Each unit was drawn
on its own: two data rows in the link unpacker, one control and one data row each
in the control unit (tested by ``unit-ctrl_apb``), in the monitor and readout and
in the formatter, and one control row each in admission and in duplicate removal.
Both rows of the monitor fell in ``gct_readout.sv``, so the registered drop
interrupt of ``gct_monitor.sv`` has no row. The formatter's draw was run as
follows.

.. code-block:: text

   dv/mutants/draw.py --seed 4 --since a6e3bfd --control 1 --data 1 format format \
     rtl/gct_format_emit.sv rtl/gct_format_load.sv

A row keeps its line when edits above it
move it or Verible realigns it, and leaves the table only when its line is gone or
it does not build. These are deliberate test
bugs, applied by ``make mutants`` to a copy of the tree, never to the product.
Each row gives the old line, the new line and the unit test that is expected to
catch it. Each mutant is built once and run on seeds 1 and 2, and it is killed
when that test fails on either seed, its assertions or its cycle watchdog
included. A build error or a wall-clock time-out is not a kill. Two survivors are
waived as equivalent by a written argument (``waived.txt``), and the other
survivors are listed as known issues (``known_survivors.txt``) unless eqy proves
them equivalent.

A survivor with a file ``dv/mutants/eqy/<id>.eqy`` is proved in the same run. The
unmutated RTL of its copy is read as gold and the mutated RTL as gate, and the row
counts as equivalent only when eqy ends with PASS. An eqy failure, an error or the
15-minute time-out is a failed row. Each proof covers the registers written by the
changed statement or, where the reset value changes, the registers and outputs that
read the changed register. The rest of the module is the same text on both sides,
so these decide the equivalence of the whole module. The logic outside their input
cone is deleted before partitioning, and the units below the mutated module are
black boxes. To keep each proof within a few minutes, some unchanged registers
that feed the cone are cut to free inputs, which can only add behaviour. A register
whose reset value differs stays out of the match points, and the gold control logic
it depends on is amended into its partition so that abc pdr can find the invariant
that holds from reset.

Every proof uses the sby strategy of eqy, with k-induction to depth 3 or with
abc pdr. The sat strategy is not used. With the installed Yosys its constraints on
the initial state of gate flip-flops cannot be met, so it passed a deliberately
non-equivalent ``gct_seq`` without checking it. Each proof below was also run once
against a gate with a real change in the same cone, and eqy rejected every one.

.. list-table::
   :header-rows: 1

   * - Row
     - Module and cone
     - Engine
     - Time (s)
   * - M12
     - ``gct_seq``, alignment loss output, slot timing amended
     - abc pdr
     - 7
   * - M15
     - ``gct_monitor_totals``, outputs of the ten sum trees
     - k-induction
     - 2
   * - M16
     - ``gct_monitor_totals``, the twelve totals rings
     - abc pdr
     - 25
   * - M18
     - ``gct_match``, registers of the event constants
     - k-induction
     - 16
   * - M21
     - ``gct_kf_recip``, registers of the Newton step
     - k-induction
     - 3
   * - M22
     - ``gct_kf_lane``, registers loaded from the ring entry
     - k-induction
     - 15
   * - M23
     - ``gct_kf_gain``, gain and w registers
     - k-induction
     - 3
   * - M26
     - ``gct_dup_row`` at 96 tracks, whole module
     - k-induction
     - 7
   * - M05
     - ``gct_router_mem`` through ``gct_router_mem_stored``, write words
     - abc pdr
     - 15
   * - M49
     - ``gct_kf_commit``, quadratic form register
     - k-induction
     - 1

The times are from the run of ``make mutants`` at commit ``7f5421c``, two rows at a
time on an eight-core machine shared with other jobs, and they cover eqy only. The
run at commit ``764ebd6``, beside two layouts, took between 2 and 69 s for the
same proofs.

M49 turns the arithmetic shift of the quadratic form into a logical one. The sum
is taken one bit wider than its products and cut to the width of the register
after the shift, which drops exactly the top bits in which the two shifts differ.
The proof cuts the half products to free inputs, and it was also run against a
gate that shifts by one bit less, which eqy rejected.

M05 resets the pick register of ``gct_router_mem`` to ones. The first write word
after reset then carries the stub of another link with its enable low, so the
module outputs differ in that word, but a test would have to check write data
that is never stored. The stub memory stores a word only while its enable is
high, so the proof reads both sides through
``dv/mutants/eqy/gct_router_mem_stored.sv``, a wrapper that zeroes every write
word whose enable is low. The pick and write registers stay out of the match
points and the enable register is amended into their partition. The proof was
also run against a gate whose enable register resets to ones and against one that
flips a pick bit in every cycle, and eqy rejected both.

M27 sets the valid bits of ``gct_dup`` at reset. A window start clears them and
the data phase loads them again before the comparator rows or the keep stage read
them, so the mutant is equivalent. ``dv/mutants/eqy/M27_long.eqy`` proves it. The
stored track fields are cut to free inputs, the valid bits and the row registers
loaded from them stay out of the match points, and the window and row control is
amended into their partitions. The proof passed in 1,169 s, 16 minutes of it in the
partition of ``removed_q``, which holds both rows. That is beyond the 15-minute
limit of ``make mutants``, so the file is not named after its row, the mutant run
does not use it and the row is still listed. The proof is run by hand in the copy
that ``make mutants`` leaves in ``build/mutants/M27``, and it was also run against
a gate that inverts the loaded valid bit, which eqy rejected. K-induction to depth
20 passed its base case but not its induction step on the ``removed_q`` partition.
After ``gct_dup`` was given its registered read requests, the proof was run again
by hand in the copy of commit ``7f5421c`` and passed in 392 s, 354 s of it in the
``removed_q`` partition. The row stays listed, because the earlier run beside two
layouts needed more than the 15-minute limit.

.. code-block:: text

   cd build/mutants/M27
   eqy -j 2 -d eqy_long -f dv/mutants/eqy/M27_long.eqy

Results
-------

``make mutants`` ran the 59 rows at commit ``7f5421c``, two at a time on an
eight-core machine shared with other jobs, in 208 s, and ended with
``54 passed, 0 failed``. Of the rows, 42 were killed, 10 were proved equivalent by
eqy and 2 are waived. M27, M31, M35, M36 and M38 survive as equivalent and are
listed in ``known_survivors.txt``. Every kill came on seed 1. The earlier run of
the 49 rows at commit ``764ebd6``, beside two layouts, took 1,040 s and gave the
same result for each of them.

The rows of the third draw gave these results.

.. list-table::
   :header-rows: 1

   * - Row
     - Change
     - Result
   * - M38
     - ``gct_cand_buf``, pick of a region without a queued row set to the last slot
     - Survivor, equivalent, because that pick is read only with the write enable low
   * - M39
     - ``gct_cand_buf``, read word set to ones when no candidate is read
     - Killed by ``unit-cand_buf``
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
   * - M45
     - ``gct_cand_buf``, read valid no longer needs a stored candidate
     - Killed by ``unit-cand_buf``
   * - M46
     - ``gct_format_emit``, last flag driven while no word is valid
     - Killed by ``unit-format``
   * - M47
     - ``gct_kf_commit``, low half of a covariance column taken as negative
     - Killed by ``unit-kf``
   * - M48
     - ``gct_kf_commit``, rounding constant of the state correction subtracted
     - Killed by ``unit-kf``
   * - M49
     - ``gct_kf_commit``, logical shift of the quadratic form
     - Equivalent, proved by eqy

Two of the kills needed checks that ``unit-cand_buf`` did not make before. M44
passed the earlier bench on both seeds, and was killed once the bench read every
position of both pages between reset and the first clear. M42 survived the first
run and was killed once the bench queued rows of both pages for one region at once
and read page 0 as soon as its row had been written. The lowest queued row must go
first, so the row of page 1 still waits in that cycle. The match unit itself never
queues rows of two pages at once, because every row of an event is written by
cycle 79 of its match window and the rows of the next event arrive later.

The formatter bench now also requires the last flag to be low while no word is
valid. The interface leaves the flag free in that state, but the stream buffer is
not reset, so the flag is gated to stay known from reset, and this check is the
simulation twin of the reset-from-X check of the formatter netlist. M46 does not
need it, because the mutated flag is high on every valid word and the earlier
bench killed it on both seeds as well.

M41 reads ``used_q`` and writes ``region_slots`` one index past the last slot. In
SystemVerilog the extra iteration changes nothing that is read, so the mutant is
equivalent. With that iteration guarded by ``s < QueueRows`` the mutant passes both
seeds, so its kill rests on the way Verilator 5.052 handles an index past the end,
the fault that ``make repro-verilator_packed_index`` shows for writes.

The rows of the fourth draw gave these results.

.. list-table::
   :header-rows: 1

   * - Row
     - Change
     - Result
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
   * - M56
     - ``gct_admit``, candidate reads compared with a position past the last, so they do not stop at the last one
     - Killed by ``unit-admit``
   * - M57
     - ``gct_dup``, fitted-track reads stop after the first slot
     - Killed by ``unit-dup`` (assertion ``read_in_phase``)
   * - M58
     - ``gct_format_emit``, hold of the header compared with all ones in the output check
     - Killed by ``unit-format`` (assertion ``output_valid``)
   * - M59
     - ``gct_format_load``, read request register reset to ones
     - Killed by ``unit-format`` (assertion ``read_position``)

Seven of these kills came from an assertion of the RTL. To see what the benches
catch alone, the seven mutated copies were built again with ``GCT_ASSERT`` defined
empty in their copy of ``rtl/gct_assert.svh`` and run on seeds 1 and 2. The bench
checks then killed M50, M52, M54, M55 and M57 on seed 1. M58 and M59 passed both
seeds. M58 changes ``held``, which only the assertion ``output_valid`` reads, so
in the product the mutant is equivalent and only that assertion can see it. M59
sends a run of read requests of page 3 from reset, without a window. The formatter
bench checked only that a read stays inside the lane, so it now also requires
every run of reads to follow a window start, to read that window's page and to
take slots 0 to 11 on consecutive cycles. With that check M59 is killed on both
seeds without the assertions.

Formal proofs
=============

SymbiYosys proves the stub router and the match arbiter at small sizes. For each
unit a checker (``dv/formal/gct_router_check.sv``, ``dv/formal/gct_match_arb_check.sv``)
keeps reference counts written from the interface specification and states every
property twice: as a clocked assertion of a single expression, which is the only
form Yosys proves, and as its concurrent twin, which Verilator runs. The unit
tests ``router``, ``arb``, ``arb_n2``, ``arb_sat``, ``arb_t11`` and ``arb_swap``
bind the checker to the unit at their own sizes, so the twins run in every
simulation of those units. They bind ``gct_formal_reset`` in the same way. The
assumptions and their covers are listed in the interface specification, section
"Formal assumptions", and the coverage report counts the covers.

Both proofs are by k-induction and hold for traces of any length. Induction needs
the counters that outlive the pipeline tied to the checker, so each formal top
(``gct_router_formal.sv``, ``gct_match_arb_formal.sv``) adds lemmas on internal
signals. The lemmas are proved together with the properties and are never
assumed.

The router proof follows one copy per event, picked freely by the solver by link,
arrival cycle and memory. The copy must be written at the address given by its
rank, with the stored fields of the routing rules, or be refused. Per memory and
event, the written copies plus the port and budget truncation counts must equal
the copies the rules select, and each count must match its closed form. The
addresses of an event must be written once each, in order from 0. Writes and
counts must carry the page of their own event, and the counts must be out before
the seeding window of the event opens.

The arbiter proof checks that each grant carries the next pending pass of its
requester with the right seed mask, that grant ``g`` goes to engine
``g mod 16`` on port ``g mod 2``, and that no engine receives a second grant within
8 cycles. A requester with a pending pass must be granted within
``NumRegions * sum(weight)`` grants. At the report every pass must have been
granted and each truncation count must equal the seeds not granted. The weights
are free at every start, so the bound is proved across weight changes. At 16
match engines no credit is carried, so the carry jobs build one match engine.
Its grant limit of 7 passes lets an event end with credit left, and the next
start may lower the weight below that credit. The cover ``credit_cut`` reaches a
credit at least 2 above the new weight.

.. list-table::
   :header-rows: 1

   * - Proof
     - Size
     - Depth
     - Result
     - Make target
   * - Router properties
     - 2 links, 1 region, memories L1 minus and L1 plus
     - Unbounded (induction length 8)
     - Pass
     - ``make formal`` (``router_prove``)
   * - Router covers
     - As above
     - 86 cycles
     - 6 of 6 reached
     - ``make formal`` (``router_cover``)
   * - Arbiter properties
     - 1 region, seed types 0 and 1 (2 requesters), 16 match engines
     - Unbounded (induction length 6)
     - Pass
     - ``make formal`` (``arb_prove``)
   * - Arbiter covers
     - As above
     - 76 cycles
     - 5 of 5 reached
     - ``make formal`` (``arb_cover``)
   * - Arbiter properties with carried credit
     - 1 region, seed types 0 and 1, 1 match engine
     - Unbounded (induction length 6)
     - Pass
     - ``make formal`` (``arb_provecarry``)
   * - Arbiter covers with carried credit
     - As above
     - 100 cycles
     - 5 of 5 reached
     - ``make formal`` (``arb_covercarry``)

``make formal`` runs the six jobs two at a time and ends with the line
``N passed, M failed``. A job that fails, stays undecided, times out or does not
build counts as failed. The rules are in ``dv/formal/formal.mk``.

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
* A run with two regions (four requesters) did not finish its induction step in
  15 minutes and is not part of ``make formal``.

Coverage
========

Line and branch coverage come from instrumented builds of every unit and
top-level test. ``make coverage-run`` runs the whole test list two at a time with
``COVERAGE=1``, so every build adds ``--coverage-line --coverage-user`` and the
configuration file ``dv/coverage/coverage.vlt`` and every test writes its own
data file to ``build/coverage``. It then runs the report, which merges the files
with ``verilator_coverage`` and checks them against the targets. ``make coverage``
runs the report alone on the data already present. ``make ci`` builds its tests
without coverage, so the figures come from ``make coverage-run`` only.

.. code-block:: text

   make coverage-run

The figures use the coverage points as Verilator defines them. A line point stands
for one block of statements, and a branch point for one arm of an ``if``, of a
``case`` item or of a conditional operator, so line coverage counts blocks rather
than source lines. An ``if`` followed by ``else if`` gets line points for its arms
instead of branch points. Continuous assignments have no points, so a file that
only instantiates and connects units has none. A point is identified by its
source position and is hit when any instance in any test reaches it. The
configuration file turns line coverage off for everything under ``dv/``, but the
cover points of ``dv/formal`` are still counted.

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

Assumption covers
-----------------

Every formal assumption has a cover that shows its trigger is reached (interface
specification, section "Formal assumptions"). The same covers run in simulation
as concurrent properties. The checkers state them with ``GCT_FORMAL_COVER``, and
``gct_formal_reset`` is bound to ``gct_router`` and ``gct_match_arb`` beside the
checkers. Its first-cycle reset assumption is an immediate assumption in the
proof and a concurrent one in simulation. A cover that is not hit, or not built,
fails the report.

.. list-table::
   :header-rows: 1

   * - Cover
     - Checker
     - Unit tests
     - Hits
   * - ``reset_released``
     - ``gct_formal_reset``
     - ``router``, ``arb``, ``arb_n2``, ``arb_sat``, ``arb_swap``, ``arb_t11``
     - 260,460
   * - ``start_back_to_back``
     - ``gct_router_check``
     - ``router``
     - 34
   * - ``replay_last_cycle``
     - ``gct_router_check``
     - ``router``
     - 17
   * - ``start_back_to_back``
     - ``gct_match_arb_check``
     - ``arb``, ``arb_n2``, ``arb_sat``, ``arb_swap``, ``arb_t11``
     - 2,830
   * - ``weight_one``
     - ``gct_match_arb_check``
     - ``arb``, ``arb_n2``, ``arb_sat``, ``arb_swap``, ``arb_t11``
     - 737

Return counting fault
---------------------

Verilator 5.052 does not count the arm of an ``if`` that ends in a ``return``.
Such an arm counts no hit however often it runs, while the ``else`` arm of the
same ``if`` is counted correctly. ``dv/coverage/return_arm.sh``
builds the smallest case (``dv/coverage/return_arm.sv``): a saturating function
whose in-range arm returns runs that arm 4 times and counts 0, and the same
function written with one return counts 4. For this reason the functions of
``rtl/`` that had such an arm (``sat_par`` in ``gct_seed_calc`` and
``gct_match_proj``, ``bump`` in ``gct_monitor_counters``) return once, at the end.
None of these arms was unreached. Before the change ``unit-match`` ran the two
saturation arms of ``sat_par`` 182,897 and 184,083 times and counted none. Package
functions have no points, so the same pattern in ``gct_kf_pkg`` and ``gct_pkg``
needs no change.

Results
-------

The figures below were measured by ``make coverage-run`` at commit ``695f61b``
from the 42 unit tests, the 35 top-level tests and the three quick measurements
on seeds 1 and 2, two at a time on an eight-core machine shared with other jobs.
The run took 947 s. Every run passed in the instrumented build except the two
runs of ``meas-efficiency``, which miss their target as a listed known issue and
still write their data. The report reads the data of seed 1 and passes with two
known misses. The commit holds the registered outputs of the link unpacker, the
control unit, the monitor and readout, admission, duplicate removal and the
formatter. Against the run at commit ``1b9b250`` their new registers added 18
line points and 22 branch points, and every one of them is hit.

.. list-table::
   :header-rows: 1

   * - Unit group
     - Line points hit
     - Branch points hit
   * - Link unpacker
     - 100 % (37 of 37)
     - 100 % (64 of 64)
   * - Stub router
     - 100 % (40 of 40)
     - 100 % (54 of 54)
   * - Stub memories
     - 100 % (6 of 6)
     - 100 % (16 of 16)
   * - Seeding engines
     - 100 % (75 of 75)
     - 100 % (62 of 62)
   * - Projection and match
     - 100 % (202 of 202)
     - 97.8 % (176 of 180)
   * - Admission and duplicate removal
     - 100 % (63 of 63)
     - 100 % (64 of 64)
   * - Kalman fitter
     - 100 % (107 of 107)
     - 100 % (40 of 40)
   * - Output formatter
     - 100 % (80 of 80)
     - 100 % (106 of 106)
   * - Constants and control
     - 100 % (136 of 136)
     - 100 % (66 of 66)
   * - Monitor and readout
     - 100 % (64 of 64)
     - 100 % (66 of 66)
   * - Top level and shared
     - 100 % (2 of 2)
     - 100 % (6 of 6)
   * - Total
     - 100 % (812 of 812)
     - 99.4 % (720 of 724)

Every file with points reaches 90 % of its line and branch points, and every
file but one reaches 100 %. ``gct_match_arb.sv`` has 94.9 % of its branch points
(74 of 78). Two of the four missed arms replace a zero weight by 1 (lines 153 and
626), and the constants check refuses a bank with a zero weight, so they are not
reached in the product. The other two belong to conditions that are constant at
every size the benches build, a block position past the last requester (line 245)
and a build with a single match engine (line 482).

The first run of this kind, at commit ``3f36c80``, passed every test, but its
report failed on an exclusion that named the line after the table write arm. The
range was moved to the arm and the run repeated. An earlier run at commit
``a6e3bfd`` found that the nine bad-link tests wrote their data under the stem of
their make rule (``tb-tag_l1l3.dat`` for ``tb-bad_link_tag_l1l3``), so the report
failed on nine missing data files and three unhit covers. The Makefile now names
every data file after the make target of its test.

Of the covers of the router checker that are not assumption covers,
``budget_refused`` is hit 5 times. ``follow_stored_last`` and ``follow_refused``
are not hit, because the simulation follows one randomly picked link, arrival
cycle and memory per event and no pick has yet landed on such a copy. Both are
listed in the known misses, and the router cover proof reaches both. The RTL
covers ``queue_full`` and ``push_into_drained_slot`` (``gct_cand_buf``),
``credit_clamped`` and ``round_bound_reached`` (``gct_match_arb``) and
``page_reused_during_replay`` (``gct_unpack``) are hit 369, 5,423, 46, 7,148 and
9,607 times. The cover point of every corner test and of every kind of bad-link
test is hit. The covers of the formal tops
(``gct_router_formal.sv`` and ``gct_match_arb_formal.sv``) are built only by the
proofs, and their cover jobs in ``make formal`` must reach them.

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
   * - ``rtl/gct_const_regs.sv``
     - 340
     - Default arm of the table write, reached only by ``TBL_NONE``, whose access sets ``err_o`` and so never enables a write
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
file as excluded with its reason and fails when one of the two is missing.
No file is left out this way at present.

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
maximum delay of 667 ps (30 % of the period) and a minimum delay of 100 ps, which
stands for the clock-to-output time of the neighbouring unit. Both are measured
from the clock pin of one register of the unit. The neighbouring unit sits on the
same balanced clock tree, so a port path sees the clock insertion delay at both
ends. The clock uncertainty is 50 ps for setup and 20 ps for hold, and hold is
repaired to a margin of 10 ps.

Input ports that drive nothing are removed after synthesis
(``syn/unused_inputs.tcl``). Both constant banks reach every unit whole, and a
unit uses only a few of their fields, so the seeding engine has 33,218 ports, of
which 31,430 are unused. No die sized for the cells of the engine has room for
that many pins. In the chip these bits are not connected to the engine.

A unit that would not route in about two hours on four cores is laid out as one
element of its array or at reduced size, with the parameters given in the
tables. Units are laid out one at a time, each from a clean checkout of the
commit in the table, so a figure belongs to that commit.

The stock final report gives the worst slack over both corners only, so
``syn/corners.tcl`` writes the worst setup and hold slack and the number of
violating endpoints of each corner. ``syn/pnr_row.py`` reads that report, the
final report, the routing log and the DRC report, and prints the row of the
table. It fails when a report or a line is missing or cannot be parsed, and
returns an error when a slack is negative or a DRC or antenna violation is left.
``make -C syn pnr UNIT=<module>`` lays out one unit and ends with its row, and
``make pnr`` lays out every unit in turn. Layout is not part of CI.

Layout results
--------------

Cells are the standard cells of the routed unit without fill and tap cells, and
the area is that of every cell and macro except the fill cells. Slack is in picoseconds. The run
time is the sum of the flow steps on four cores of a machine shared with other
builds.

.. list-table::
   :header-rows: 1

   * - Unit
     - Parameters
     - Cells
     - Macros
     - Area (µm²)
     - Utilization
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - DRC
     - Antenna
     - Run time
     - Commit
     - Make target
   * - Tracklet pipeline (``gct_seed_calc``)
     - None
     - 9,778
     - 0
     - 1,278
     - 49 %
     - 534.8
     - 33.8
     - 1,098.3
     - 9.9
     - 0
     - 0
     - 0:43
     - ``168e2df2c9c5``
     - ``make -C syn pnr UNIT=gct_seed_calc``
   * - Admission lane (``gct_admit_lane``)
     - One of the 8 lanes
     - 8,515
     - 0
     - 1,546
     - 50 %
     - 1,069.8
     - 42.6
     - 1,304.3
     - 10.1
     - 0
     - 0
     - 0:36
     - ``44ebe8e2a64e``
     - ``make -C syn pnr UNIT=gct_admit_lane``
   * - Link unpacker (``gct_unpack``)
     - ``NumLinks`` 2
     - 11,363
     - 6
     - 3,015
     - 49 %
     - 688.5
     - 40.3
     - 1,168.1
     - 7.9
     - 0
     - 0
     - 0:45
     - ``01a37bce7c09``
     - ``make -C syn pnr UNIT=gct_unpack``
   * - Stub router (``gct_router``)
     - ``NumLinks`` 2, ``NumRegions`` 1
     - 17,972
     - 0
     - 2,372
     - 53 %
     - 862.8
     - 42.3
     - 1,166.7
     - 8.4
     - 0
     - 0
     - 0:52
     - ``01a37bce7c09``
     - ``make -C syn pnr UNIT=gct_router``
   * - Duplicate removal (``gct_dup``)
     - ``NumRegions`` 2
     - 21,936
     - 0
     - 3,194
     - 46 %
     - 922.2
     - 43.6
     - 1,238.2
     - 7.6
     - 0
     - 0
     - 0:47
     - ``01a37bce7c09``
     - ``make -C syn pnr UNIT=gct_dup``
   * - Control sequencer (``gct_seq``)
     - None
     - 9,854
     - 0
     - 1,181
     - 49 %
     - 496.8
     - 56.9
     - 686.6
     - 13.4
     - 0
     - 0
     - 0:52
     - ``01a37bce7c09``
     - ``make -C syn pnr UNIT=gct_seq``
   * - Match lane (``gct_match_lane``)
     - One of the 16 lanes of an engine
     - 5,816
     - 0
     - 667
     - 48 %
     - 937.6
     - 43.3
     - 1,435.4
     - 30.3
     - 0
     - 0
     - 0:28
     - ``0ee37dd795d1``
     - ``make -C syn pnr UNIT=gct_match_lane``
   * - Output formatter (``gct_format``)
     - ``NumLanes`` 1
     - 35,987
     - 18
     - 9,351
     - 46 %
     - 586.0
     - 46.4
     - 1,085.0
     - 10.9
     - 0
     - 0
     - 1:31
     - ``9d25ffba6647``
     - ``make -C syn pnr UNIT=gct_format``
   * - Kalman prediction stage (``gct_kf_predict``)
     - One of the 8 lanes
     - 35,846
     - 0
     - 4,747
     - 46 %
     - 178.4
     - 42.4
     - 1,090.9
     - 9.4
     - 0
     - 0
     - 1:19
     - ``2fa8cc51f68f``
     - ``make -C syn pnr UNIT=gct_kf_predict``
   * - Monitor (``gct_monitor``)
     - ``NumLinks`` 1, ``NumRegions`` 1
     - 42,606
     - 0
     - 6,136
     - 47 %
     - 709.5
     - 41.2
     - 1,137.8
     - 5.4
     - 0
     - 0
     - 1:07
     - ``a491c64c343f``
     - ``make -C syn pnr UNIT=gct_monitor``
   * - Seeding engine (``gct_seed_engine``)
     - One of the 16 engines, ``SeedType`` 0
     - 44,226
     - 0
     - 5,839
     - 47 %
     - 190.0
     - 43.1
     - 905.1
     - 8.7
     - 0
     - 0
     - 1:25
     - ``01a37bce7c09``
     - ``make -C syn pnr UNIT=gct_seed_engine``

The seeding engine was laid out with its unused constant bank inputs removed, which
leaves 1,788 of its 33,218 ports. Its first layout with them removed passed pin
placement, placement, clock tree synthesis and global routing, and was ended in
detailed routing by the out-of-memory killer of the shared machine at 4.2 GB. The
second run resumed from global routing and peaked at 12.7 GB in detailed routing.
The earlier layout of commit ``d2b9e8a`` had stopped at pin placement with all
ports.

The formatter was laid out from commit ``9d25ffb``. Since then its stream output
``trk_tlast_o`` is gated by ``trk_tvalid_o`` (one AND gate), and no later layout was
run. Its 18 register files (64x64, nine rows of two) hold the output buffer of the
track stream. Its detailed routing was ended once by the end of a session and resumed from
global routing, so the run time counts the second routing only.

The monitor was laid out first from commit ``a6e3bfd``, before its drop interrupt and
readout stream were registered (681.1 ps setup at WC, 7.2 ps hold at BC), and again
from commit ``a491c64`` with them registered, the row above.

Units larger than about 60,000 cells are laid out by their sub-modules. A
sub-module takes its inputs from registers of its parent, so its input maximum
delay is 10 % of the period (222 ps) instead of the 30 % of a unit port
(``PNR_SUBMODULES`` in ``syn/Makefile``). The match lane has 937.6 ps of setup
slack, more than the 444 ps between the two budgets. The sequencer keeps the
unit budget, because some of its inputs come from the link unpacker.

The first layout of ``gct_seed_calc`` used a hold uncertainty of 50 ps and no
hold margin and ended with 16 hold violations of a few picoseconds at BC, on
paths from its ports. A second attempt with a 20 ps margin found 660 violating
endpoints after clock tree synthesis, short paths between registers among
them, and stopped when the repair reached its buffer limit. The hold
uncertainty was then lowered to 20 ps, because both ends of a hold check see the
same clock edge, and the margin to 10 ps. With these settings no hold violation
is left. This layout still measured the port delays from the ideal clock edge.

With the port delays measured from the ideal clock edge, the admission lane
(commit ``d5b95fd1b82f``) stopped in clock tree synthesis. Hold repair found 531
violating endpoints, down to -116.1 ps at WC on paths from the candidate inputs,
because the port paths did not see the clock insertion delay, and reached its
buffer limit after 1,828 buffers. Measured from a register clock pin, 9 endpoints
violated hold after clock tree synthesis and were repaired with 9 buffers.

The first layout of the link unpacker (commit ``58f14d81ee9c``) also measured the
port delays from the ideal clock edge. It stopped in clock tree synthesis, where
hold repair found 932 violating endpoints, down to -180.7 ps at WC on paths from
the link inputs into the delay line, and reached its buffer limit after 2,301
buffers. In the second layout, with the delays measured from a register clock
pin, hold repair after clock tree synthesis found 424 violating endpoints, the
worst of them (-43.7 ps) at the data inputs of the register files, and repaired
them with 632 buffers.

``make -C syn reset-x`` simulates the routed netlist of ``gct_seed_calc`` in
Icarus with the cell models of the PDK. Every register starts at X and every data
input is left open. After four cycles of reset, ``valid_o`` must be low and known
for 16 cycles. The check passes. The netlist has not been run against a unit
test, because ``gct_seed_calc`` has no test of its own.

Units without a figure
----------------------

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
     - About 261,000 cells. Its prediction stage ``gct_kf_predict`` is laid out. The stages ``gct_kf_gain`` (86,005 cells) and ``gct_kf_commit`` (88,499) are each too large to route alone on this machine and were not tried. ``gct_kf_recip`` (34,960 cells) has 9,393 ports. Its layouts at 45 % and at 8 % core utilization stopped at pin placement for lack of pin positions, and a third at 6 % passed placement, clock tree synthesis and global routing, and was stopped by the out-of-memory killer in detailed routing at 21.1 GB, because the die that the ports need gives a large routing grid. The rest of the lane is 16,725 cells, of which 9,229 are in its four delay lines
     - ``make -C syn pnr UNIT=gct_kf_recip``
   * - Stub memories (``gct_stubmem``)
     - ``NumMems`` 1
     - Not laid out. The synthesis step of the flow gives 57,139 cells for one memory, whose four banks are held twice, once for seeding and once for matching, in flops. Layouts near 60,000 cells took about 18 GB in detailed routing here, and the machine's 24 GB were shared with the other layouts and builds, so the run was not started
     - ``make -C syn pnr UNIT=gct_stubmem``
   * - Control (``gct_ctrl``)
     - Full size
     - About 214,700 cells, of which ``gct_const_regs`` with both constant banks holds 205,506 and is too large to route. The sequencer is laid out as ``gct_seq``, and the rest of the unit is 529 cells
     - ``make -C syn pnr UNIT=gct_seq``

Known issues
============

A test that fails because of an issue below is listed in ``dv/known_failures.txt``
and does not fail ``make test``. A row of that file names a test, or one seed of
it.

.. list-table::
   :header-rows: 1

   * - Issue
     - Reason or status
   * - The displaced build and spy capture are not built
     - Not yet built. The top level rejects ``BUILD_DISPLACED`` at elaboration
   * - Efficiency of 95.3 % against the 98 % target (``meas-efficiency`` fails)
     - With seed types 0 and 1 only, a track is found only through its L1 and L2 pair. Tracks are lost to the pair issue deadline, to full 16-seed buffers and after seeding, in that order of frequency by an estimate outside the tree. Measured again after the fit rounding with the same result. Seed types 2 to 7 are not built yet
   * - Fairness measured at the arbiter alone
     - ``unit-arb_sat`` measures the grant shares over 1,000 saturated events. No top-level run measures them
   * - Admission reads one candidate position per cycle
     - Enough for the 32 positions of two seed types. Eight seed types need two positions per cycle and the displaced build four
   * - Layout of eleven units and sub-modules only
     - The seeding engine, the tracklet pipeline, one admission lane, the link unpacker, the stub router, duplicate removal, the control sequencer, one match lane, the formatter, the monitor and the Kalman prediction stage are laid out without violations. The stub memories, three large stages of the Kalman lane, the match engine's own logic and the constant banks have no layout figure, for the reasons given in the section "Units without a figure"
   * - Full-design timing rests on two workarounds of OpenSTA
     - OpenSTA keeps one tag for every input delay and leaves the delay out of the tag hash, so the arrival search of a module with thousands of delayed inputs did not end. ``make synth`` delays only the inputs that reach a timing arc and spreads them over ideal virtual clocks of the clock's waveform, 256 inputs to a clock. Both are exact for ideal clocks, and ``gct_dupr`` (all 38,341 inputs delayed) and ``gct_dup_row`` (one clock) gave the same slacks with and without them
   * - Negative slack of two Kalman stages in their own runs
     - ``gct_kf_predict`` (-39.3 ps, 5 endpoints) and ``gct_kf_update`` (2 endpoints) fail against the generic input delay of 30 % of the period on an input that passes through 1.5 ns of logic before its first register. In the Kalman lane that input comes from a register and the path has 526.1 ps
   * - Netlist checks on some units only
     - The synthesized netlists of the formatter, the link unpacker and the monitor each pass ``tb-smoke`` in place of their RTL (``make gate-test``). The builds for control and for admission and duplicate removal were stopped by the out-of-memory killer of the shared machine, and the whole design, at about 5 kB per cell in Verilator, was not built. Reset from X passes on the synthesized control, unpacker, admission and duplicate removal, monitor and formatter, and on the routed unpacker, router and sequencer. The seeding, match, fitter and stub memory units and the whole block were not run
   * - Seed buffer mapped to flops before memory inference in ``make synth``
     - The seed buffer of ``gct_seed`` is one array with 16 write ports, on which Yosys ran ``opt_mem_priority`` for 26 minutes without end. ``syn/synth_top.sh`` maps it to flops right after elaboration. One array per engine would remove the workaround
   * - Constant tables are flops, not double-buffered SRAM
     - The requirements place the cuts, windows and fit tables in SRAM. Both banks are flops (2 x 16,298 bits), because SRAM would need a copy per reader of the two large tables and take about as much area, as the architecture manual gives in the section "Memories". The banks reach every unit whole, so one seeding engine has 33,218 input ports, 31,430 of them unused. The layout flow removes unused inputs, and the top level must not route them
   * - Candidate buffer queue bound checked in simulation only
     - The second row that a region receives in one cycle waits in a queue of four rows. The bound rests on the schedule (every row written by cycle 79 of the match window, reads from cycle 96) and is checked by the assertions ``queue_has_room`` and ``no_read_of_queued_page``, not by a proof. The reduced match build of ``make -C syn timing-gct_match`` sends every write to one port, so synthesis removes the queue there. The buffer alone has 815 ps of slack (``make -C syn timing UNIT=gct_cand_buf``)
   * - Coverage is not part of CI
     - The instrumented run took 5 minutes on six cores with a warm compiler cache, and an earlier run on two cores took about 40 minutes, more than CI can hold beside its other steps. The figures in the section "Coverage" were measured at commit ``695f61b``, in 947 s with two parallel jobs on the shared machine
   * - Formal proofs at small sizes
     - The arbiter is proved at two requesters with sixteen match engines and with one. A proof at four requesters did not finish its induction step in 15 minutes. At two links the router never meets the limit of four copies per cycle, so port truncation is covered by ``unit-router`` only. A run on a copy without the credit cut, which should fail, did not finish within 600 s
   * - Five mutants survive as equivalent without a proof in the mutant run
     - M27 is proved equivalent by ``dv/mutants/eqy/M27_long.eqy`` in about 20 minutes, beyond the 15-minute limit of the run. M31, M35, M36 and M38 are equivalent by the arguments in ``known_survivors.txt``, and an eqy proof of M31 was rejected because it also passed a real change. No eqy proof of M38 was tried. ``M27_long.eqy`` passed again at commit ``7f5421c`` in 392 s, and once took 1,169 s under load. Two further rows are waived
   * - Unit benches whose stimulus does not follow the seed
     - The arbiter, match and seeding benches reseed from a parameter, and the router, stub memory and unpacker benches use their own generator, so their seeds change only the random initial values
   * - Register timings that the specification leaves open
     - The specification does not say what a change of ``LINK_EN`` or ``ALIGN_CFG`` means in the middle of a slot with traffic, nor the cycle in which alignment lost is set or a refused swap shows its code. The top-level tests change those registers only between events and read the status far from slot edges, so a fault at those edges would not be caught. The limit of 112 match passes cannot be reached with two seed types (16 requesters of at most four passes) and is checked by the arbiter benches only
   * - Mutant draws may pick lines that only an assertion reads
     - ``dv/mutants/draw.py`` drew M58, which changes ``held`` in ``gct_format_emit``, a signal that only the ``output_valid`` assertion reads. It is equivalent in the product and killed by that assertion alone
   * - Readout record write cycle not specified
     - The record is written in cycle 729 of its event, and the scoreboard judges room in the FIFO at cycle 720. A wrong drop when the FIFO is full at cycle 720 but has room by cycle 729 would not be caught
   * - Unused arbiter bank input
     - ``gct_match_arb`` keeps its ``bank_i`` port, which the credit cut no longer needs
   * - Bad-link tests rest on conventions outside the specification
     - The specification gives the links no layer groups and has no per-link flag register or link interrupt. The bad-link tests take the layer groups of the event generator (link ``3r`` carries L1 and L3, ``3r + 1`` L2 and L4, ``3r + 2`` L5 and L6) and check the flag as the link's bit of the error mask in the event header and the readout record
   * - Simulator faults worked around
     - Verilator 5.052 drops a struct field of a wide register assigned field by field (``make repro-verilator_wide_field``, worked around in ``gct_cand_buf``), writes out-of-range packed indices into other bits (``make repro-verilator_packed_index``, no longer reachable because the match unit keeps its indices in range) and counts no hit for an ``if`` or ``case`` arm that ends in ``return`` (``dv/coverage/return_arm.sh``). The kill of mutant M41 rests on how Verilator handles an index past the end of a vector; in SystemVerilog the mutant is equivalent, and the table counts it as killed
