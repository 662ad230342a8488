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
     - Register map, CRC, tag vote, constant table map and check, event and frame classes, stub generator, stub file reader and writer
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
   * - ``dv/tb/tb_standin_gct_top.sv``
     - Behavioural stand-in with the ports of ``gct_top``, used only to bring up the testbench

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
constant tables and one for counters.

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
a page drop. A dropped event is removed from the expected stream and counted, and
its readout record is expected with tracks sent 0 and the page drop bit set.

Readout records are compared word by word, in event order, with ``TLAST`` on word
3 only. A record that never arrives, because the next record belongs to a later
event or the test ends, counts as dropped. The specification gives no cycle for
the record write, so the scoreboard takes it to lie between cycles 792 and 1024 of
the event. A record may be dropped only if fewer than four FIFO words were free in
cycle 792, and must be dropped if fewer than four were free in cycle 1024. The
free words follow from the records written before it and the words accepted.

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

Running
-------

The rules are in ``dv/tb/tb.mk``. ``make tb-build`` builds the testbench into
``build/tb`` from ``dv/tb/files.f``, the reference model and ``dv/tb/tb_files.f``.
``make tb-<test>`` runs one test on that build with ``SEED`` (default 1), and
passes when the simulation exits with 0 and prints a line starting with ``PASS``.
A test does not rebuild the bench, so ``make tb-build`` must run first. The tests are
listed in ``dv/tb/tests.txt``, and ``make tb-tests`` runs them all. With
``TB_STANDIN=1`` the testbench is built into ``build/tb_standin`` against the
stand-in, which runs the reference model behind the port rules as the scoreboard
reads them. The stand-in is never part of a design file list.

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
   * - ``+STANDIN_FAULT=<n>``
     - Plants a known error in the stand-in (1 late header, 2 wrong track word, 3 page freed on its last acceptance, 4 wrong counter, 5 no counter wait state, 6 early swap, 7 smaller readout FIFO)

Test plan
=========

Every test ends with the counter, status and interrupt checks of the scoreboard.
The status gives the result on the design with seed 1, as run by ``make test``.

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
   * - ``reset_mid_traffic``
     - Reset while events are in flight, an APB read started in reset, then frames and an APB write in the first cycle after reset, and a new alignment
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
     - ``arb``, ``arb_sat``, ``arb_n2``, ``arb_t11``, ``match``, ``match_n1``, ``match_n2``, ``match_n16``
     - Grant sequence against the closed-form loop over 400 to 1,000 events, 400 match events with every corner reached
   * - Admission and duplicate removal
     - ``admit``, ``dup``, ``dupr_n1``, ``dupr_n2``, ``dupr_n8``
     - Guests, merges, quotas, ties and chains of removals
   * - Kalman fitter
     - ``kf``, ``kf_n1``, ``kf_n2``, ``kf_n8``
     - 576 slots against a sequential implementation of the fit arithmetic, with saturation, table edges and interleaved banks. Directed slots take one update in L6 at the pT cut, the largest ``rinv`` and ``tanl`` (``p1`` and ``p2`` saturate) and six-stub fits of low-pT helices with stubs on the exact circle
   * - Output formatter
     - ``format``, ``format_n1``, ``format_n2``, ``format_n8``
     - Ranking, caps, emission at E + 8 and the drop rule under long backpressure
   * - Constants and control
     - ``ctrl_apb``, ``ctrl_seq``, ``ctrl_swap``
     - Every register, alignment and loss, strobe cycles, swaps and refused swaps
   * - Monitor and readout
     - ``monitor``
     - Counters, saturation, clear, readout records under long backpressure
   * - Reference model
     - ``model``
     - 173 checks against hand-worked values, and the prediction of fit step 2 against the exact circle for ``|a| <= 0.31``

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
     - Routed, fmax 594 MHz at the slow corner, 0 setup violations, 16 hold violations at the fast corner on port paths
     - ``gct_seed_calc`` alone, ASAP7, both corners
     - ``make -C syn pnr UNIT=gct_seed_calc``

The efficiency, fit accuracy, isolation and fairness targets of the requirements
have not been measured. The event generator writes the stubs and the
double-precision fits for them, but no run compares the block's output with the
truth yet.

Parameter ranges
================

.. list-table::
   :header-rows: 1

   * - Parameter
     - Values simulated
     - Values elaborated by Yosys
   * - Links (``NumLinks``)
     - 1, 2, 24
     - 24
   * - Memories (``NumMems``)
     - 1, 2, 64
     - 64
   * - Regions and seed types of the seeding array
     - 1x1, 1x2, 2x1, 8x2, 1x8
     - 2x2 (unit), 8x2 (top level)
   * - Match engines
     - 1, 2, 16
     - 16
   * - Regions of the match unit
     - 8
     - 2 (unit), 8 (top level)
   * - Kalman lanes
     - 1, 2, 8
     - 2 (unit), 8 (top level)
   * - Regions of admission and duplicate removal, lanes of the formatter
     - 1, 2, 8
     - 8

``make elab`` checks each unit alone, the seeding, match and fitter units at two
instances of their arrays, and then the top level with its own connections. A
check of the whole flattened design was started once and had not finished after
40 minutes, so it is not part of the flow. Combinational loops across unit
boundaries are found by Verilator, which flattens the whole design in
``make lint`` and reports any loop.

Mutants
=======

The mutant table ``dv/mutants/mutants.tsv`` holds 30 one-line faults, drawn by
``dv/mutants/draw.py`` with ``shuf`` from a fixed random source over the RTL of
every unit, 15 in control logic and 15 in data paths. These are deliberate test
bugs, applied by ``make mutants`` to a copy of the tree, never to the product.
Each row gives the old line, the new line and the unit test that is expected to
catch it. A mutant is killed when that test fails, its assertions or its cycle
watchdog included. A build error or a wall-clock time-out is not a kill. Two
survivors are waived as equivalent by a written argument (``waived.txt``), and the
other survivors are listed as known issues (``known_survivors.txt``).

Known issues
============

A test that fails because of an issue below is listed in ``dv/known_failures.txt``
and does not fail ``make test``.

.. list-table::
   :header-rows: 1

   * - Issue
     - Reason or status
   * - The displaced build, spy capture and the SymbiYosys proofs are not built
     - Not yet built. The top level rejects ``BUILD_DISPLACED`` at elaboration
   * - Efficiency, fit accuracy, isolation and fairness targets not measured
     - No run compares the output with the generator's truth yet
   * - Admission reads one candidate position per cycle
     - Enough for the 32 positions of two seed types. Eight seed types need two positions per cycle and the displaced build four
   * - Coverage and formal targets are not in CI
     - Every unit now runs at the top level, so both are due. Neither flow exists yet
   * - Ten surviving mutants (M05, M12, M15, M16, M18, M21, M22, M23, M26, M27)
     - Most change a reset value or a loop bound and look equivalent, but none has a new test or an eqy proof yet. Reasons in ``known_survivors.txt``. Eighteen of the 30 are killed and two are waived
   * - Layout of one unit only
     - Only ``gct_seed_calc`` has been laid out. It keeps 16 hold violations of a few picoseconds at the fast corner on paths from its ports after one attempt. No other unit and no full-design synthesis (``make synth``) has been run
   * - Kalman fitter timing margin
     - Synthesis of one lane with ideal wires at the slow corner gives a worst arrival of 2,129 ps against the 2,222 ps clock, which leaves too little for wires. Splitting the gain and commit products into half products is the planned fix and is not in this tree
   * - CI time above ten minutes
     - One run of ``.ci/run`` on a fresh clone took 26 minutes on an eight-core machine that was also running other builds. The top-level testbench takes several minutes to compile, and the elaboration checks about seven
