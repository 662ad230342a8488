============
Architecture
============

Glencoe-TF is a chain of processing steps that each own one 72-cycle window
per event. A step reads a buffer page that an earlier step has finished and
writes a page of its own, and whatever it has not finished when its window
ends is dropped and counted. No step waits for another, so the latency of an
event is fixed by the schedule and does not depend on any event's content.

Block diagram
=============

.. code-block:: text

               24 stub links + framing words
                          |
                 +-----------------+      vote       +----------------------+
                 |  link unpacker  |---------------->|  constants and       |<--> APB
                 |  24 lanes, CRC  |<----------------|  control: sequencer, |
                 +-----------------+  windows, desc  |  tables, swap        |--> irq
                          | replay                   +----------------------+
                 +-----------------+                     | windows, constants
                 |   stub router   |                     v   (to every unit)
                 |  24 -> 64 ports |
                 +-----------------+
                          | writes
                 +-----------------+
                 |  stub memories  |  64 x 4 banks x 4 pages, two copies
                 +-----------------+
              seeding copy |     | matching copy
                 +------------+  |
                 |  seeding   |  |
                 |  engines   |  |
                 +------------+  |
                   seed buffers  v
                 +---------------------+
                 | projection & match  |  16 engines, DRR arbiter
                 +---------------------+
                          | candidate buffers
                 +---------------------+     +-----------------+
                 | admission           |---->|  Kalman fitter  |  8 lanes x 24 threads
                 | duplicate removal   |<----|                 |
                 +---------------------+     +-----------------+
                          | keep mask            | fitted tracks
                 +---------------------+<--------+
                 |  output formatter   |---> track AXI4-Stream (128 bits)
                 +---------------------+
                          | reports from every step
                 +---------------------+
                 | monitor and readout |---> readout AXI4-Stream (64 bits)
                 +---------------------+

Schedule and pages
==================

The control unit counts slots from the alignment and sends every unit a
registered window strobe with the event descriptor (event number, tag,
constants bank, link error mask). The window offsets are listed in the
schedule table of the interface specification. They leave each step at least
16 cycles after the previous window ends for its pipeline drain, so no
combinational path and no data dependency crosses a window boundary.

Every buffer between two steps is paged by the low bits of the event number.
The number of pages follows from the time between the first write of a page
and the last read of it.

.. list-table::
   :header-rows: 1

   * - Buffer
     - Pages
     - Written
     - Last read
     - Reason for the page count
   * - Link buffers
     - 2
     - cycles 4 to 75
     - cycle 161
     - Address ``c`` is read in cycle 90 + ``c`` and rewritten two events later in cycle 148 + ``c``
   * - Stub memories
     - 4
     - from cycle 90
     - cycle 345
     - The match stream of an event ends after the router of the fourth event later starts
   * - Seed buffers
     - 2
     - from cycle 176
     - cycle 328
     - The match unit latches the counts at its window start and reads seeds in its first 64 cycles
   * - Candidate buffers
     - 2
     - from cycle 264
     - cycle 408
     - Admission reads every position within 48 cycles of its window start
   * - Fit input buffers
     - 4
     - from cycle 360
     - cycle 592
     - The fit of an event spans two slots
   * - Fitted-track buffers
     - 4
     - from cycle 568
     - cycle 792
     - Threads write only after their sixth pass
   * - Output buffer
     - 8
     - from cycle 720
     - cycle 1088 with TREADY high
     - Six pages for the schedule, two for backpressure

Unit interfaces
===============

Every unit boundary carries registered signals only. The fixed latencies at the
boundaries are part of the shared package (``ReplayLatency``,
``MemReadLatency`` and ``ReadLatency``).

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Signals
   * - Link unpacker
     - Control
     - Majority vote of each cycle, link report of each event
   * - Link unpacker
     - Router
     - Replay of arrival cycle ``c`` of every good link in window cycle ``c + 2``
   * - Router
     - Stub memories
     - Up to 256 bank writes per cycle, page counts
   * - Stub memories
     - Seeding engines, match engines
     - One row of four stubs per memory and cycle, with the page count
   * - Seeding engines
     - Match unit
     - Seed counts of both pages, two read ports of four seeds
   * - Match unit
     - Admission
     - One candidate read port per region
   * - Admission
     - Kalman fitter
     - One fit-input write port per lane
   * - Kalman fitter
     - Duplicate removal, formatter
     - Two read ports per lane
   * - Duplicate removal
     - Formatter
     - Keep mask of the 96 threads
   * - Every step
     - Monitor
     - A count report per event

Match arbiter
=============

The arbiter issues the grant sequence of the interface specification without a
feedback loop. Every pass of every requester is a token, and the rank of a token
is its position in the grant sequence of the event. The ranks depend only on the
data latched at the event start, the pointer and the carried credit. They are
computed once per event in a three-cycle pipeline, and the issue step compares
every rank with a step counter. In step ``c`` the tokens of rank ``2c`` and
``2c + 1`` are granted, and a build with fewer than eight match engines grants the
token of rank ``c`` every ``8 / NumMatchEngines`` cycles. The matching tokens are
encoded directly into the grant port registers, and the first grant reaches the
ports 5 cycles after the start.

A visit is the run of passes that one requester receives in one round. The rank
of a token is the number of passes in the visits ahead of its own, plus its place
within the visit. Visits are summed in blocks of eight requesters, and the block
sums are combined by a parallel prefix in round order. Only the prefix and the
encoding trees of the issue step grow in depth with the requester count, by one
level for each doubling.

.. list-table::
   :header-rows: 1

   * - Cycle after the start
     - Step
   * - 0
     - Seed counts, quotas and weights latched, carried credit cut to the weight
       of the requester at the pointer
   * - 1
     - Eligible seeds and passes, round of every pass, visit sizes, block sums and
       the first two levels of the prefix
   * - 2
     - Passes ahead of each visit inside its block, rest of the prefix, passes of
       each round below and from the pointer
   * - 3
     - Rank of every pass
   * - 4 to 59
     - Issue steps
   * - 61
     - Pointer, credit and truncation counts updated

The rank counts from the pointer. A visit at or above the pointer skips the
passes of its round below the pointer, and a visit below the pointer follows all
passes of its round from the pointer up.
