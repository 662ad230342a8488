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
``MemReadLatency`` and ``ReadLatency``). The link unpacker registers the replay
stub after the row select of its register files. It reads its link buffers one
cycle ahead of the replay position, from the position's next value, so the replay
still leaves it ``ReplayLatency`` cycles after the route window start. A read
request to another unit's buffer is counted in a register of its own, and a
stream is loaded into its output register from the next head of its queue.

The control unit registers its request to the monitor, and a counter access
therefore takes two wait states. The APB response (``prdata_o``, ``pready_o`` and
``pslverr_o``) is the one exception to the rule. It is decoded from the access in
the same cycle, as APB expects of a slave, and it leaves the block without reaching
another unit. The interrupt, the track stream and the readout stream leave the
block from registers. The interrupt of a dropped readout record reaches the control
unit one cycle after the drop.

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
   * - Control
     - Monitor
     - Counter access, one request at a time, answered after one cycle
   * - Monitor
     - Control
     - Counter response, interrupt of a dropped readout record

Memories
========

Every RAM is an instance of ``gct_ram_1r1w``, which reads one word and writes
another in the same cycle. Read data follow the read enable by one cycle, and a
read of the word being written returns the old word. Simulation builds keep every
array in flops. The ASAP7 build (``GCT_ASAP7_MACROS``) tiles an array of more
than 4,096 bits onto 64x64 register files, or onto the 32x46 or 128x64 shape that
its parameters name, and smaller arrays stay in flops. The write mask of the
register files is tied high.

.. list-table:: Register files of the ASAP7 platform (1R1W)
   :header-rows: 1

   * - Macro
     - Words
     - Bits
     - Size (um)
   * - ``fakeregfile_32x46``
     - 32
     - 46
     - 6.08 x 16.80
   * - ``fakeregfile_64x64``
     - 64
     - 64
     - 8.36 x 28.00
   * - ``fakeregfile_128x64``
     - 128
     - 64
     - 8.36 x 33.60

The platform also has single-port SRAMs without a write mask
(``fakeram7_64x21``, ``64x25``, ``64x28``, ``64x256``, ``128x64``, ``256x32``,
``256x34``, ``256x256`` and ``2048x39``). None is used, because every buffer
below is read and written in the same cycle, and splitting one by page to fit a
single port would make it shallower still.

The table lists every RAM and every register array of more than 2,000 bits in
the prompt build. Bits count all instances. Fill is the share of the macro bits
that hold data.

.. list-table:: Memories of the prompt build
   :header-rows: 1

   * - Array
     - Purpose
     - Instances
     - Words x bits
     - Ports
     - Bits
     - Implementation
     - Macros
     - Fill
   * - Link buffer (``gct_link_lane``)
     - Stub words of two slots for the replay
     - 24
     - 144 x 64
     - 1R1W
     - 221,184
     - ``fakeregfile_64x64``, 3 deep x 1 wide
     - 72
     - 75 %
   * - Stub memory, seeding and matching copies (``gct_stubmem_cell``)
     - Stubs of four pages, one copy per reader
     - 512
     - 32 x 61
     - 1R1W
     - 999,424
     - Flops
     - 0
     - 
   * - Seed buffers (``gct_seed``)
     - 16 seeds per engine and page, read four at a time
     - 1
     - 512 x 82
     - 2R of four words, 16W
     - 41,984
     - Flops
     - 0
     - 
   * - Stub copies of the seeding engines (``gct_seed_engine``)
     - Inner and outer stubs of the pair loop
     - 16
     - 64 x 43
     - 2R, 4W
     - 44,032
     - Flops
     - 0
     - 
   * - Candidate buffer (``gct_cand_buf``)
     - Rows of four candidates of two pages, one copy per region
     - 8
     - 16 x 1,776
     - 1R1W
     - 227,328
     - ``fakeregfile_32x46``, 1 x 39
     - 312
     - 50 %
   * - Candidate queue (``gct_cand_buf``)
     - Rows waiting for their region's write port
     - 1
     - 4 x 1,784
     - 1R per region, 1W
     - 7,136
     - Flops
     - 0
     - 
   * - Fit input, fit part (``gct_kf_lane``)
     - Candidates of four pages for the lane
     - 8
     - 64 x 341
     - 1R1W
     - 174,592
     - ``fakeregfile_64x64``, 1 x 6
     - 48
     - 89 %
   * - Fit input, metadata (``gct_kf_lane``)
     - Identifier, hits and stub origins
     - 8
     - 64 x 90
     - 1R1W
     - 46,080
     - ``fakeregfile_64x64``, 1 x 2
     - 16
     - 70 %
   * - Fitted-track buffer (``gct_kf_lane``)
     - One copy per read port
     - 16
     - 64 x 250
     - 1R1W
     - 256,000
     - ``fakeregfile_64x64``, 1 x 4
     - 64
     - 98 %
   * - Formatter staging (``gct_format_load``)
     - Track words of two events per lane
     - 8
     - 32 x 128
     - 1R1W
     - 32,768
     - Flops
     - 0
     - 
   * - Formatter key table (``gct_format_load``)
     - Ranking keys of the 96 threads
     - 1
     - 96 x 29
     - All
     - 2,784
     - Flops
     - 0
     - 
   * - Output buffer (``gct_format``)
     - Eight pages of 65 track words
     - 1
     - 520 x 128
     - 1R1W
     - 66,560
     - ``fakeregfile_64x64``, 9 x 2
     - 18
     - 90 %
   * - Readout FIFO (``gct_readout``)
     - Readout records
     - 1
     - 64 x 64
     - 1R1W
     - 4,096
     - Flops
     - 0
     - 
   * - Constant banks (``gct_const_regs``)
     - Two banks of every table
     - 1
     - 2 x 16,298
     - APB, all bits to the units
     - 32,596
     - Flops
     - 0
     - 
   * - Duplicate-removal table (``gct_dup``)
     - Order, hits and origins of the 96 threads
     - 1
     - 96 x 107
     - All
     - 10,272
     - Flops
     - 0
     - 
   * - Merge tables (``gct_admit_lane``)
     - Hit pattern and origins of the admitted candidates
     - 8
     - 12 x 78
     - All
     - 7,488
     - Flops
     - 0
     - 
   * - Monitor counters (``gct_monitor_counters``)
     - Saturating counters of the register map
     - 1
     - 301 x 16
     - All
     - 4,816
     - Flops
     - 0
     - 
   * - Readout history (``gct_monitor_totals``)
     - Tag, error mask and counts of 16 events
     - 1
     - 16 x 195
     - 1R1W
     - 3,120
     - Flops
     - 0
     - 
   * - Link stub flags (``gct_link_lane``)
     - One flag per slot cycle and page
     - 24
     - 144 x 1
     - All
     - 3,456
     - Flops
     - 0
     - 

The prompt build has 530 register files, 218 ``fakeregfile_64x64`` and 312
``fakeregfile_32x46`` (``make -C syn macros``).

Every pass takes the same number of cycles, so the two rows that reach the
candidate buffer in one cycle belong to grants ``2c`` and ``2c + 1``, and the rows
of an event arrive 20 to 75 cycles after its match window starts. Both grants of
a cycle can belong to one region. While the other regions have no pass left, the
pointer stays in the region and all eight passes of its two seed types follow
each other, so the region takes two rows of four candidates (1,776 bits each) in
each of four cycles. At eight seed types it takes 32 rows over 16 cycles in the
same way. Admission reads a page no earlier than 96 cycles after the match window
of its event starts, while the next event writes the other page, so a read and a write
never meet on one row.

A register file takes one write per cycle, so a region that takes two rows in
one cycle needs two copies of its rows, 56 ``fakeregfile_64x64`` macros in which
its 16 rows fill an eighth of the bits. The candidate buffer keeps one copy per
region instead, and each region writes one row per cycle. When both rows of a
cycle belong to one region, the row of port 0 is written and the row of port 1
waits in a queue of four rows shared by the eight regions. A region without a new
row writes its lowest queued row, and the place it frees can take a new row in
the same cycle.

The queue grows only in a cycle in which both rows belong to one region and no
other region has a queued row, so it then holds rows of that region alone. A
region writes a row in every cycle from its first row until none is left, and
takes at most eight rows, two per cycle, so at most four of its rows wait at any
time, and the queue never holds more than four. Every queued row is written
within four cycles of the last row of the event, by cycle 79, long before
admission reads the page. Assertions check that no row enters a full queue and
that no queued row belongs to a page that is read or cleared.

The 16 rows of a region (two pages, two seed types, four passes) are placed on 39
``fakeregfile_32x46`` macros, which they fill to half. The table compares the
organizations of the buffer for the eight regions. Each was synthesized alone as
described in the verification manual, section "Synthesis and timing", and its
area counts the Liberty area of the macros (82 µm² for a 32x46 and 229 µm² for a
64x64 register file).

.. list-table:: Candidate buffer organizations, eight regions
   :header-rows: 1

   * - Organization
     - Register files
     - Fill
     - Area (µm²)
     - Measured by
   * - Two copies per region on ``fakeregfile_64x64``, the earlier organization
     - 448
     - 25 %
     - 110,108
     - ``make -C syn timing UNIT=gct_cand_buf`` at commit ``01a37bc``, one region, times eight
   * - One copy per region in flops
     - 0
     - 
     - 219,808
     - ``make -C syn timing UNIT=gct_cand_buf`` at commit ``82545a8``, one region, times eight
   * - One copy per region on ``fakeregfile_32x46`` with the queue
     - 312
     - 50 %
     - 48,947
     - ``make -C syn timing UNIT=gct_cand_buf``

At eight seed types a region holds 64 rows, which fill 28 ``fakeregfile_64x64``
macros to 99 %, 224 in all, and the queue holds 16 rows, half of the 32 rows a
region takes in an event. Its last row is written by cycle 91. The row-wide word
gives admission a row of four positions per cycle, which eight seed types need.
The buffer then takes 117,668 µm², 51,369 µm² of them macros, with 519 ps of
setup slack at the slow corner (``make -C syn timing UNIT=gct_cand_buf
PARAMS="-G NumTypes=8"``). Two copies per region would
take 448 register files at 50 % fill, whose Liberty area alone is 102,737 µm².

The stub memories are flops because each copy holds only 1,952 bits. The four
banks of a memory are written at different rows in the same cycle and its two
copies are read at different rows, so a register file mapping would need two
32x46 macros per copy, 1,024 in all.

Both banks of the constant tables are flops in ``gct_const_regs`` (2 x 16,298
bits) and are wired to every unit, which indexes the bank named in the event
descriptor. The largest tables are listed below.

.. list-table:: Large constant tables
   :header-rows: 1

   * - Table
     - Bits per bank
     - Readers
     - Reads
   * - ``gap_recip``
     - 6,336 (11 seed types x 32 x 18)
     - 16 seeding engines, each the row of its seed type
     - One entry per engine and cycle
   * - ``fit_recip``
     - 4,608 (256 x 18)
     - 8 Kalman lanes
     - One entry per lane and cycle
   * - ``win_phi``, ``win_z``
     - 2,112
     - Match unit
     - Seed types in use, latched at the window start
   * - ``cov_init``
     - 1,056
     - 8 Kalman lanes
     - One row per thread start
   * - The 18 other tables
     - 2,186
     - Most units
     - At the window start, or per fit pass (``var_phi``, ``var_z``)

The constant tables stay in flops, although the requirements place the cuts,
windows and fit tables in double-buffered SRAM. The two large tables are read
every cycle by many engines at addresses of their own, and a register file gives
one read per cycle, so each reader would need a copy of its own. The seeding
engines would hold 16 copies of their row of ``gap_recip`` (64 words of 18 bits
with both banks, one 64x64 register file each) and the Kalman lanes 8 copies of
``fit_recip`` (512 words of 18 bits, four 128x64 register files each). That is
48 register files at 28 % fill and 12,734 um² of macros inside the engine
arrays. Both banks of the two tables in flops are 21,888 flops of 6,383 um²
(footprint of ``DFFHQNx1``), to which the read multiplexers of the 24 readers
are added. The saving would be small at best, so the tables were left in flops.
The windows and the smaller tables are latched whole at a window start or read
per fit pass, and a single read port would have to stream them in ahead of their
use, so they stay in flops as well.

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
