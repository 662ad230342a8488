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

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Status
   * - ``smoke``
     - Register reset values, ``PSLVERR`` on an unmapped read and on a write to ``ID``, four single-track events, then ``COUNTER_CLEAR``
     - Passes on the stand-in
   * - ``random``
     - 20 events of one to six chains and up to 80 noise stubs, with random header bits 31:12, trailer delays and idle insertion
     - Passes on the stand-in
   * - ``empty_between_full``
     - Full events with 48 chains each, separated by empty slots
     - Passes on the stand-in
   * - ``crc_last_word``
     - Full events in which the last stub of link 0, 11 or 23 is corrupted, so the link fails on its CRC while the other full links pass
     - Passes on the stand-in
   * - ``full_links``
     - Three events with 72 stubs on every link, 1728 per event
     - Passes on the stand-in
   * - ``boundary``
     - Chains inside the edge band on either side of regions 0, 7, 3 and 4, for both seed types, found in two regions and sent once
     - Passes on the stand-in
   * - ``range_edges``
     - Every stub field at the edges of its range, layers 6 and 7, tags 000 and FFF, header bits 31:12 set, chains at the ``rinv_max`` cut and stubs on the edge and z bands
     - Passes on the stand-in
   * - ``spurious_header``
     - Headers on twelve links and on one link before alignment, neither aligning, then a wrong tag on link 0, a tag shared by links 1 to 13 only, and a second header on link 5
     - Passes on the stand-in
   * - ``link_errors``
     - Every link fault and a disabled link carrying a bad frame, then random faults
     - Passes on the stand-in
   * - ``swap_last_cycle``
     - Shadow writes and read-back during traffic, a swap request completing in cycle 71, a second request while pending, writes to banks in use, the old bank freed after its last release, a refused swap and the swap interrupts
     - Passes on the stand-in
   * - ``backpressure``
     - A last word accepted in cycle 720 of the event eight slots later (dropped) and one cycle earlier (kept), then random and long track stream stalls against the drop rule
     - Passes on the stand-in
   * - ``readout_backpressure``
     - Readout stream held low for long stretches while the track stream stays on time, records dropped and counted, and the readout drop interrupt
     - Passes on the stand-in
   * - ``reset_mid_traffic``
     - Reset while events are in flight, an APB read started in reset, then frames and an APB write in the first cycle after reset, and a new alignment
     - Passes on the stand-in
