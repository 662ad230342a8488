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
                 +-----------------+                     | windows, table writes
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
     - Admission reads the 32 rows of a region within 48 cycles of its window start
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
``pslverr_o``) is the one exception to the rule, because APB expects it in the
first cycle of the access phase. Its window and error decode is registered from
the address of the cycle before, which is that of the same access, so only the
data select and ``pready_o`` are combinational from the ports, and the response
leaves the block without reaching another unit. The interrupt, the track stream and the readout stream leave the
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
     - One candidate read port per region, a row of four positions per read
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
     - Counter response, interrupts of a dropped readout record and a dropped spy selection, spy status
   * - Control
     - Monitor
     - Spy registers and a restart strobe of the every-Nth count
   * - Formatter
     - Monitor
     - Copy of every output buffer write
   * - Link ports
     - Monitor
     - Registered copy of every link word, for spy capture

In the displaced build the candidates, the fit inputs and the fitted tracks carry
``d0`` (``cand5_t``, ``fit5_wr_t`` and ``fitted5_t``). Admission, the Kalman fitter,
duplicate removal and the formatter take these records as type parameters whose
defaults are the prompt records, and accept either the record or a packed vector of
its width, because a type cannot be selected by the build parameter. The fitter
selects its build by ``NumPar`` and the other units by the width of the record they
are given, and each reads the fields through a copy in the record of its build. Admission and duplicate removal pass ``d0`` along
without reading it, and the formatter places it in the track word. Admission also
takes the reset value of its fit quotas as a parameter (``DefaultFitQuota``),
because the displaced build has defaults of its own.

Memories
========

Every RAM but one is an instance of ``gct_ram_1r1w``, which reads one word and
writes another in the same cycle. Read data follow the read enable by one cycle, and a
read of the word being written returns the old word. Simulation builds keep every
array in flops. The ASAP7 build (``GCT_ASAP7_MACROS``) tiles an array of more
than 4,096 bits onto 64x64 register files, or onto the 32x46 or 128x64 shape that
its parameters name. A smaller array stays in flops unless its instance names a
macro shape (``ForceMacro``), as every stub memory bank does. The write mask of
the register files is tied high.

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
``256x34``, ``256x256`` and ``2048x39``). Only the read-back copy of the constant
tables uses one (``gct_ram_1rw`` on ``fakeram7_2048x39``), because APB reads and
writes never meet in one cycle. Every other buffer below is read and written in
the same cycle, and splitting one by page to fit a single port would make it
shallower still.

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
     - ``fakeregfile_32x46``, 1 deep x 2 wide
     - 1,024
     - 66 %
   * - Seed buffers (``gct_seed``)
     - 16 seeds per page, read four at a time, one buffer per engine
     - 64
     - 32 x 82
     - 2R of four words, 1W
     - 167,936
     - Flops
     - 0
     - 
   * - Stub copies of the seeding engines (``gct_seed_engine``)
     - Inner and outer stubs of the pair loop
     - 64
     - 64 x 43
     - 2R, 4W
     - 176,128
     - Flops
     - 0
     - 
   * - Candidate buffer (``gct_cand_buf``)
     - Rows of four candidates of two pages, one copy per region
     - 8
     - 64 x 1,776
     - 1R1W
     - 909,312
     - ``fakeregfile_64x64``, 1 x 28
     - 224
     - 99 %
   * - Candidate queue (``gct_cand_buf``)
     - Rows waiting for their region's write port
     - 1
     - 16 x 1,784
     - 1R per region, 1W
     - 28,544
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
   * - Spy stub store (``gct_spy_capture``)
     - Stub words of one link, for one kept event and the next
     - 24
     - 128 x 64
     - 1R1W
     - 196,608
     - ``fakeregfile_128x64``
     - 24
     - 100 %
   * - Spy framing store (``gct_spy_capture``)
     - Framing words and kinds of one link
     - 24
     - 128 x 33
     - 1R1W
     - 101,376
     - ``fakeregfile_128x64``
     - 24
     - 52 %
   * - Spy map store (``gct_spy_capture``)
     - Arrival cycle and valid bits of each cycle with a word
     - 1
     - 128 x 55
     - 1R1W
     - 7,040
     - ``fakeregfile_128x64``
     - 1
     - 86 %
   * - Spy track store (``gct_spy``)
     - Track words of the kept event
     - 1
     - 64 x 128
     - 1R1W
     - 8,192
     - ``fakeregfile_64x64``, 1 x 2
     - 2
     - 100 %
   * - Spy input delay (``gct_spy_capture``)
     - Link words of the last four cycles
     - 1
     - 4 x 2,376
     - All
     - 9,504
     - Flops
     - 0
     - 
   * - Table read-back copy (``gct_const_regs``)
     - Both banks of every constant table, for APB reads
     - 1
     - 2,116 x 24
     - 1RW
     - 50,784
     - ``fakeram7_2048x39``, 2 deep
     - 2
     - 32 %
   * - Loaded bits of the read-back copy (``gct_const_regs``)
     - Words written since reset
     - 1
     - 2,116 x 1
     - All
     - 2,116
     - Flops
     - 0
     - 
   * - Gap reciprocal copies (``gct_recip_table`` in ``gct_seed_calc``)
     - Both banks of the row of the engine's seed type
     - 64
     - 64 x 18
     - 1R1W
     - 73,728
     - ``fakeregfile_64x64``, 1 deep
     - 64
     - 28 %
   * - Fit reciprocal copies (``gct_recip_table`` in ``gct_kf_recip``)
     - Both banks of ``fit_recip``, one copy per lane
     - 8
     - 512 x 18
     - 1R1W
     - 73,728
     - ``fakeregfile_128x64``, 4 deep
     - 32
     - 28 %
   * - Loaded bits of the reciprocal copies (``gct_recip_table``)
     - Entries written since reset
     - 72
     - 64 x 1 or 512 x 1
     - All
     - 8,192
     - Flops
     - 0
     - 
   * - Start and measurement tables (``gct_kf_lane``)
     - Both banks of ``cov_init``, ``var_phi`` and ``var_z``
     - 8
     - 2 x 1,344
     - All
     - 21,504
     - Flops
     - 0
     - 
   * - Match tables (``gct_match``)
     - Both banks of the radii, windows, quotas and weights of the built seed types
     - 1
     - 2 x 1,963
     - All
     - 3,926
     - Flops
     - 0
     - 
   * - Duplicate-removal rows (``gct_dup_row``)
     - Order, hits and origins of the stored tracks of one lane
     - 8
     - 12 x 105
     - All
     - 10,080
     - Flops
     - 0
     - 
   * - Admitted candidates (``gct_admit_lane``)
     - The candidates admitted to the lane's 12 slots, also the merge table
     - 8
     - 12 x 456
     - All
     - 43,776
     - Flops
     - 0
     - 
   * - Monitor counters (``gct_monitor_counters``)
     - Saturating counters of the register map
     - 1
     - 493 x 16 and 8 x 32
     - All
     - 8,144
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

At commit 150ca5e, ``make -C syn macros`` counts 1,613 register files in the prompt
build (1,024 ``fakeregfile_32x46``, 508 ``fakeregfile_64x64`` and 81
``fakeregfile_128x64``) and 2 ``fakeram7_2048x39``. Spy capture accounts for 2 of
the ``fakeregfile_64x64`` and 49 of the ``fakeregfile_128x64``.

Every pass takes the same number of cycles, so the two rows that reach the
candidate buffer in one cycle belong to grants ``2c`` and ``2c + 1``, and the rows
of an event arrive 20 to 75 cycles after its match window starts. With eight
regions the two grants of a cycle belong to two regions, and a region takes at
most one row in every four cycles. The buffer is nevertheless built for a region
that owns every grant, as in a build with one region, where all 32 passes of its
eight seed types follow each other and the region takes two rows of four
candidates (1,776 bits each) in each of 16 cycles. Admission reads row ``i`` of a page ``97 + i`` cycles after the
match window of its event starts (``98 + i`` with eleven seed types), while the
next event writes the other page, so a read and a write never meet on one row.

A register file takes one write per cycle, so a region that takes two rows in one
cycle would need two copies of its rows. The candidate buffer keeps one copy per
region instead, and each bank of a region writes one row per cycle. When both
rows of a cycle belong to one bank, the row of port 0 is written and the row of
port 1 waits in a queue shared by all regions. Each region selects one queued row
per cycle, its lowest, and writes it unless the bank of that row takes a new row in
the cycle. The place it frees can take a new row in the same cycle. With a bank per
page, the region selects the rows of the earlier event first. One row per region
keeps the queue to one multiplexer per region, as with a single bank.

The queue grows only in a cycle in which both rows belong to one bank and no other
bank has a queued row, so it then holds rows of that bank alone. A bank writes a
row in every cycle from its first row until none is left, except that the rows of a
later event wait for those of the earlier one. The queue therefore holds at most
half the rows that a region takes in one event, 16 with eight seed types and 22
with eleven. Once the last row of an event has arrived, its bank drains one queued
row per cycle for as long as no new row of the bank arrives. With eight seed types
a region has one bank for both pages, and the 16 cycles of a slot in which no row
arrives drain the queue before the next event writes, so every row of an event is
written by cycle 91 of its match window. From nine seed types on, that wait no
longer fits in the 16 cycles. A region that takes a burst at the end of one event
and another at the start of the next would then keep writing new rows, and its
queued rows of the first event would wait until after admission had read their
page. Each page of a region therefore has a bank of its own from nine seed types
on, and the next event's rows neither take the write port of the page being drained
nor go ahead of its queued rows. With eleven seed types the last row is written in
cycle 97 of the match window, the cycle of the first read in the prompt schedule,
so admission starts its reads one cycle later in that build (``ReadStart`` of
``gct_admit``). The unit test ``cand_buf_t11`` drives this worst burst and reads
the last queued row in the first cycle allowed. Assertions check that no row enters
a full queue and that no queued row belongs to a page that is read or cleared.

The 64 rows of a region (two pages, eight seed types, four passes) fill 28
``fakeregfile_64x64`` macros to 99 %, 224 in all. With eleven seed types each page
bank holds 44 rows on 28 macros at 69 %, which gives 448 in all, as many as one
bank of 88 rows two macros deep, and the queue holds 22 rows in flops. The row-wide
word gives admission a row of four positions per cycle. Two copies per region would
take 448 register files at 50 % fill. With two seed types the buffer had 16 rows
per region on 39 ``fakeregfile_32x46`` macros, and the table compares the
organizations that were synthesized for that build, each alone as described in the
verification report, section "Synthesis and timing", with the Liberty area of the
macros (82 µm² for a 32x46 and 229 µm² for a 64x64 register file).

.. list-table:: Candidate buffer organizations with two seed types, eight regions
   :header-rows: 1

   * - Organization
     - Register files
     - Fill
     - Area (µm²)
     - Measured by
   * - Two copies per region on ``fakeregfile_64x64``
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

Every stub memory bank is a register file, although a bank holds only 1,952 bits,
below the wrapper's threshold. The four banks of a memory are written at
different rows in the same cycle, and the two copies are read at different rows,
so each bank of each copy has a macro of its own. Its 61-bit entry is tiled over
two ``fakeregfile_32x46`` macros, which are smaller than one ``fakeregfile_64x64``
at half depth. The entry is not packed to 46 bits, because the candidates carry
the whole stored stub to admission, the fitter and duplicate removal, which read
56 of its bits. The table gives the Liberty area of the macros of the 512 banks.

.. list-table:: Stub memory bank organizations, 512 banks
   :header-rows: 1

   * - Organization
     - Register files
     - Area (µm²)
   * - One ``fakeregfile_64x64`` per bank at half depth
     - 512
     - 117,414
   * - Two ``fakeregfile_32x46`` per bank
     - 1,024
     - 84,391
   * - Entry packed to 46 bits, one ``fakeregfile_32x46`` per bank (not possible)
     - 512
     - 42,195

One memory synthesized alone (``make -C syn timing-gct_stubmem``, one memory)
falls from 53,480 cells and 8,360 flops to 329 cells, 64 flops and 16 register
files, and from 7,183 µm² to 1,365 µm², with 1,287 ps of setup slack at the slow
corner. The 64 flops left are the page counts and the stream positions.

Edge bands
==========

A stub in an edge band is stored in its home region as a primary copy and in the
neighbouring region as a secondary copy (interface specification, section
"Routing"). The router marks every request with its class (primary, lower band or
upper band, from the sign of the stored phi) and ranks the requests of one memory
and arrival cycle by class and then by link. The primary copies take the write
ports first, and the lower band takes the odd port of those left. The count stage
of each memory keeps the number of stored copies and one count per band, and stores
a band copy only while its band holds fewer than 4 copies. When the lower band
reaches its limit within a cycle, the bank multiplexers skip its refused copies, so
the upper-band copies behind them still take consecutive addresses. A flood of one
band therefore never takes a write port from the primary copies or from the other
band, and at least 24 of the 32 places are left to the primary copies.

A seeding engine forms pairs from the primary and upper-band copies of its
memories and visits its inner stubs one per cycle in three groups, each in address
order (interface specification, section "Pairs and the issue deadline"). A
lower-band copy takes no visit and is in no pair. Visit ``v`` counts from 0 across
the groups and the pairs are ordered by ``(v, j)``, so the pairs of the first
group are a prefix of the pair list.

.. list-table:: Visit groups of a seeding engine
   :header-rows: 1

   * - Group
     - Inner stubs visited
     - Outer stubs compared
   * - 1
     - Every primary copy
     - Primary copies
   * - 2
     - Every upper-band copy
     - Primary and upper-band copies
   * - 3
     - Every primary copy with a compatible upper-band outer copy
     - Upper-band copies

The visit number of a pair of two primary copies depends on the primary inner
copies alone. These pairs therefore keep their issue cycles, their pair truncation
and their seed buffer positions whatever band copies the inner and outer memories
hold, and the seeds on upper-band copies take the positions behind them. The lower
band changes no pair.

The load stream fills a primary and an upper-band mask for the inner entries and
another pair of masks for the outer entries. A copy is upper-band when its primary
flag is clear and its stored phi is 16384 or more. In groups 1 and 2 each visit
takes the lowest set bit of the primary mask while it is not empty, and of the
upper-band mask after that, and compares the stub with the outer entries of both
masks. A visit of group 1 queues its hits on the primary outer entries and keeps
its hits on the upper-band outer entries in a store indexed by the inner address.
A memory holds at most 4 upper-band copies (``BandLimit``), so the store has 4 bits
per inner address, one for each upper-band outer copy in address order, and the
load records the rank of each outer copy among the upper-band ones. Group 3 needs
no second fetch. After the last visit of group 2 the engine pushes the non-empty
entries of the store in inner address order, one per cycle, each in the cycle in
which a fetch of that visit would have pushed its hits. Visit ``n`` thus reaches
the queue ``n`` cycles after visit 0, and the later stages keep their cycle
numbers. Every issued pair carries a flag that it was formed in group 1, for the
triplet engine (section "Triplet engines").

Admission decides a guest from the candidate alone (interface specification,
section "Admission"). A candidate whose hit layers hold no primary copy is a guest,
and the lane reads neither the helix nor any report of the router. A guest takes no
slot and is compared with no other candidate. A region that holds the stubs of a
track as copies alone therefore drops its candidates of that track and leaves the
track to the neighbour, which holds the same stubs as primary copies.

Each lane reads one row of four positions per cycle. In the cycle after the read it
tests every position for a primary stub and compares its hit mask and origins with
the 12 slots, with the four positions of the row ahead, whose admissions reach the
slots one cycle too late, and with the earlier positions of its own row. In the
next cycle the positions are decided in order, each with the admissions ahead of it
in the row, and the quota left and the next slot of the type are carried from row
to row. The outcome equals the rule applied one position at a time.

A flood of a region's edge band truncates none of the neighbour's own stubs while
the neighbour holds at most 24 per memory and event, and it changes none of the
neighbour's pairs of two primary copies, their triplets or their seed buffer
positions. The stubs of the band are still the neighbour's data by the routing
rule, so a track of the neighbour whose pairs, triplet windows or match windows
reach into the band, or that uses its stubs, can change. The seeds on the copies
can take the match quota that the neighbour's own seeds leave. The default match
quotas of a region need at most 14 passes, which is its whole share of the
grants, so the copies take no grant from the region's own seeds. With quotas above
the grants the seeds on the copies can take grants from them.

The candidates that the copies add to the neighbour also reach tracks away from
the band:

* a track that shares two stubs with the track of an added candidate can be
  removed by it in duplicate removal,
* the tracks of added candidates take places under the region cap and the 64
  tracks of the event.

An added candidate of copies alone is a guest, which takes no slot and changes no
other candidate. A flood of the lower band forms no pair, and the seeds that a flood
of the upper band adds follow every seed of two primary copies in the seed buffer
and, within their seed type, in admission. The copies of one band keep their ports
and places whatever the other band receives. A flood of one edge band therefore
changes no pair, seed or candidate at the region's other edge, and it reaches a
track there only through the caps above.

A boundary track with stubs in both regions is admitted in each region that forms
a candidate of it with a primary copy. Duplicate removal then keeps one of the fits
when they share at least two stubs (interface specification, section "Duplicate
removal").

Triplet engines
===============

The displaced build adds seed types 8 to 10, and the seeding unit builds a triplet
engine (``gct_seed_triplet``) for every type from ``FirstTripletType`` up. A
triplet engine contains the pair engine of its own type (``gct_seed_engine``),
which loads the outer page, orders and issues the pairs under the issue deadline
and computes the pair helix exactly as for a pair type. Because its type is a
triplet type, the pair engine applies no cut and admits nothing, and it hands every
issued pair on with its helix, its addresses and the flag of a pair of two primary
copies. The triplet engine loads the page of its third memory into a second
register file of 32 entries (phi, z, r) in the same eight cycles as the outer page,
with a mask of the primary and upper-band entries and one of the upper-band
entries alone.

Every issued pair then passes the stages below, one pair per cycle. The window
test compares the pair with the primary and upper-band third entries at once, so a
lower-band copy never confirms a pair. Both signs of each difference are formed
side by side, so the window test and the phi distance need one subtraction each. A
tree of four-way, four-way and two-way stages picks the in-window entry with the
smallest phi distance, the lower address winning a tie, and takes the stub's phi
and r from the register file in its first stage. For a pair of two primary copies
an upper-band entry carries a late bit above its distance, so it is picked only
when the window holds no primary entry, and the triplet is then late. The
arithmetic and cuts sit in ``gct_seed_triplet_calc``.

.. list-table:: Triplet stages after the pair pipeline
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - ``rinv * R`` and ``tanl * R`` at the third radius
   * - 2
     - Window centres ``phi_w`` and ``z_w``, saturated
   * - 3
     - Window test and phi distance of all 32 entries
   * - 4 to 6
     - Selection tree
   * - 7
     - ``rinv * c.r``, and the ``z0`` cut
   * - 8
     - Pair line at the third stub, saturated
   * - 9
     - ``e3``, saturated
   * - 10
     - ``e3 * d0_gain``
   * - 11
     - ``d0``, negated, shifted and saturated
   * - 12
     - ``d0 * rinv_corr`` and ``d0 * phi0_corr``, and the ``d0`` cut
   * - 13
     - Corrected ``rinv`` and ``phi0``, saturated
   * - 14
     - ``rinv`` cut, registered seed

A passing late triplet is not written when it leaves the arithmetic. Up to 4 of
them (``LateLimit``) wait in a buffer of seed records in the issue order of their
pairs, and a further one is counted as seed-buffer truncation. The last pair of an
event leaves the pair pipeline in cycle 69 of the seeding window, so the other
triplets are written by cycle 83. The waiting ones follow in cycles 84 to 87, one
per cycle, each counted as truncation instead when the buffer is full, and the
engine is done in cycle 88, in the next event's window. The event's bank and page
bits travel with every pair through the stages, and the seed count and the
truncation count of the seed buffer are cleared by done, not by the window start.
The register file of the third page is read for the last time in cycle 72, and the
next event's first row rewrites it in cycle 74, which an assertion checks. The next event issues no pair
before cycle 13 of its window, so the two events never meet in the stages. A
triplet seed is written to the seed buffer page of its own event, while a pair
engine writes the page of the current window. The report of the seeding unit takes
the counts of every engine in its own done cycle and pulses in cycle 89 of the
window in the displaced build, against cycle 71 in the prompt build. The last late
triplet is written in cycle 87, so the seed counts are complete in cycle 88, when
the match window of the event takes them. An assertion of the seeding unit checks
that no seed is written to a page from that cycle on.

The seed records of the displaced build carry ``d0`` and the third stub address
(``seed3_t``). The seeding unit has a type parameter, ``seed_rec_t``, for the record
of its seed buffers and read ports. It is ``seed_t`` by default, so the prompt build
is unchanged, and the displaced build sets it to ``seed3_t`` with ``NumTypes =
11``. An initial assertion checks that the record matches the number of types. A
pair engine of the displaced build writes its seeds with ``d0`` and the third
address 0 (``seed3_of``).

The seeding unit keeps the triplet tables as table copies of their own, each
holding a row for every built seed type. The triplet cuts (``trip_dphi``,
``trip_dz``, ``d0_max``) are the columns 5 to 7 of the cut rows on the bus, so with
triplet types the ``z0_max`` copy takes column 4 only. The gains (``d0_gain``,
``rinv_corr``, ``phi0_corr``) are columns 0 to 2 of the rows of table
``TBL_TRIP_GAIN``, and one more copy holds the radii, of which the engines read
the third layer. Their reset values are ``DefaultTripConsts`` of the default
constant set, which also holds the ``z0_max`` defaults of the triplet types in the
displaced build.

One triplet engine of type 8 synthesized alone (``make -C syn timing
UNIT=gct_seed_triplet``) has 91,513 cells and the register file of its gap
reciprocals. Its worst setup slack at the slow corner is 126.8 ps, on a path from
the ``d0_gain`` input into the ``d0`` product, and 575.6 ps between registers.

Constant tables
===============

Every table has two banks, and each unit keeps a copy of both banks of the tables
that it reads, and of no others. The control unit decodes an accepted APB table
write into the table, row, column and bank, and sends it one cycle later on the
table write bus (``const_wr_t``, 44 bits). The seeding and Kalman units register
the bus once more before it fans out to their engines. A copy is read with the
bank bit of the event or thread that uses it. Writes are accepted only for a bank
that is not in use, and they reach every copy within three cycles, long before an
event can take the bank, so a swap takes effect at the same event as with a
single copy.

.. list-table:: Table copies of the prompt build
   :header-rows: 1

   * - Tables
     - Unit
     - Copies
     - Bits per copy
     - Read
   * - ``gap_recip``, row of the seed type
     - Seeding engine (``gct_seed_calc``)
     - 64
     - 2 x 576
     - One entry per cycle
   * - ``fit_recip``
     - Kalman lane (``gct_kf_recip``)
     - 8
     - 2 x 4,608
     - One entry per cycle
   * - ``cov_init``, ``var_phi``, ``var_z``
     - Kalman lane (``gct_kf_lane``)
     - 8
     - 2 x 1,344
     - Thread start, each pass
   * - Seeding cuts, one row per seed type
     - Seeding unit (``gct_seed``)
     - 1
     - 2 x 632
     - Whole window
   * - ``radius``, ``min_layers``, ``win_phi``, ``win_z``, ``match_quota``, ``weight``
     - Match unit (``gct_match``)
     - 1
     - 2 x 1,963
     - Window start
   * - ``fit_quota``
     - Admission (``gct_admit``)
     - 1
     - 2 x 256
     - Window start
   * - ``region_cap``, ``q_chi2_tight``, ``q_chi2_loose``, ``q_hits``
     - Formatter (``gct_format``)
     - 1
     - 2 x 91
     - Window start
   * - ``edge_band``, ``z_band``
     - Router (``gct_router``)
     - 1
     - 2 x 27
     - Window start
   * - ``weight``, ``fit_quota``, ``region_cap``
     - Control (``gct_const_regs``)
     - 1
     - 2 x 452
     - Constants check

The match unit holds only the seed types that are built, and a Kalman lane holds
``cov_init`` for every seed type. The seeding cuts of a seed type are wired to the
engines of that type, which select the bank of their window.

Every flop copy is an instance of ``gct_table_copy``, which holds both banks of one
table, reset to the default constant set, and takes from the bus the writes of its
own table. It returns both banks whole (``banks_o``) and the bank selected by
``bank_i`` (``table_o``). The seeding unit uses the first, because its engines
select the bank themselves, and every other unit the second.

.. list-table:: Parameters of ``gct_table_copy``
   :header-rows: 1

   * - Parameter
     - Meaning
   * - ``Table``
     - Table identifier on the bus (``table_e``)
   * - ``Rows``, ``Cols``, ``Width``
     - Shape of one bank, entries right aligned in the bus data
   * - ``RowBits``, ``ColBits``
     - Low bits of the outer and inner index that are compared with the row and
       column number, none for a table of one row or one column
   * - ``FirstCol``
     - Inner index of the first column held
   * - ``OpenCol``
     - The last column also takes every inner index above its own
   * - ``Default``
     - Reset value of one bank

Where fewer index bits are compared than the bus carries, a higher index aliases
to a lower row or column. The control unit sends only entries inside their tables,
so the aliasing is never seen on the bus. The seeding cuts are five copies, one for
each column width, and the copy of ``z0_max`` takes every inner index from 4 up.
The control unit's own copies are written from the decoded APB access in its
access cycle, one cycle ahead of the bus.

The two reciprocal tables are read in every cycle by every engine, so each reader
has a register file of its own (``gct_recip_table``), with both banks in one
macro and the bank in the top address bit. The read rate leaves no port to share
between two readers. A register file has no reset, so every entry carries a
loaded bit that reset clears, and an entry not written since reset reads as its
value in the default constant set, which the unit holds as a constant table. The
read takes the place of the register that held the table entry before, so the
pipelines keep their length.

The control unit keeps its own copy of every table in a single-port RAM, written
by the same APB access, and every APB table read is served from it, so a read
never takes a port that an engine reads. The RAM holds 1,058 words per bank, the
tables packed back to back with the bank in the lowest address bit. A read is
issued in the setup phase, when the address is already stable, and its data are
returned in the first cycle of the access phase. A write takes the port in its
access cycle, in which no read is due. The RAM has no reset, so every word carries
a loaded bit that reset clears, and a word not written since reset reads as its
value in the default constant set. The constants check reads the weights, fit
quotas and region caps of the shadow bank from the flop copies above.

The input bits of the two most replicated engines were measured with
``make -C syn ports-<module>`` at commit a16f740 and, with the same target, on the
sources of commit 9adfc0f, where every unit received both banks whole.

.. list-table:: Input bits per engine
   :header-rows: 1

   * - Module
     - Both banks whole (9adfc0f)
     - Table write bus
   * - ``gct_seed_engine``
     - 33,108
     - 714
   * - ``gct_kf_lane``
     - 33,123
     - 571

Match arbiter
=============

The arbiter issues the grant sequence of the interface specification without a
feedback loop. Grant ``g`` of an event belongs to region ``g mod NumRegions``, so
each region owns every eighth grant, 14 in all, and runs its own deficit
round-robin over its seed types with its own pointer and carried credit. Every
pass of every requester is a token, and the rank of a token is its position in
the grant sequence of its region. The ranks of a region depend only on that
region's seed counts and quotas, the weights latched at the event start, and the
region's pointer and carried credit. They are computed once per event in a
three-cycle pipeline, and rank ``j`` of region ``r`` becomes grant number
``j * NumRegions + r``. The issue step compares every grant number with a step
counter. In step ``c`` the tokens of grant numbers ``2c`` and ``2c + 1`` are
granted, and a build with fewer than eight match engines grants number ``c``
every ``8 / NumMatchEngines`` cycles. The matching tokens are encoded directly
into the grant port registers, and the first grant reaches the ports 5 cycles
after the start. A grant number that no token of its region holds is left
empty.

A visit is the run of passes that one seed type of a region receives in one
round. The rank of a token is the number of passes in the visits of its region
ahead of its own, plus its place within the visit. Visits are summed in blocks of
eight seed types, and the block sums of a region are combined by a parallel
prefix in round order. The regions are ranked side by side, so the depth of the
rank pipeline depends on the number of seed types alone. Only the encoding trees
of the issue step grow in depth with the requester count, by one level for each
doubling.

.. list-table::
   :header-rows: 1

   * - Cycle after the start
     - Step
   * - 0
     - Seed counts, quotas and weights latched, carried credit of each region cut
       to the weight of the seed type at its pointer
   * - 1
     - Eligible seeds and passes, round of every pass, visit sizes, block sums and
       the first two levels of the prefix
   * - 2
     - Passes ahead of each visit inside its block, rest of the prefix, passes of
       each round below and from the pointer
   * - 3
     - Rank and grant number of every pass
   * - 4 to 59
     - Issue steps
   * - 61
     - Pointer and credit of each region, truncation counts and the passes granted
       per seed type updated

The rank counts from the pointer of its region. A visit at or above the pointer
skips the passes of its round below the pointer, and a visit below the pointer
follows all passes of its round from the pointer up. After the last issue step
each region takes its pointer and credit from its own last grant of the event, and
a region without a grant keeps both.

Because no region can take another region's grants, the seeds of one region
never change the grants of another. A flood of one region or seed type changes
the grants of another region only where it changes that region's seeds (section
"Edge bands"). Under saturation every seed type receives its weight share of each
region's grants, as long as no seed type of weight ``w`` could be owed more than
its four passes in one event. Constants check code 4 refuses the weight sets for
which that can happen, from the 14 grants of one region.

Kalman lane
===========

A lane holds 24 thread contexts in a ring whose length equals the depth of the
update pipeline. The ring position advances in every cycle. Even events own the
even positions and odd events the odd ones, and the thread at position ``p`` is
slot ``p / 2`` of its event. A thread reads its candidate from the fit input buffer
at its position, passes through the update and meets its own position again 24
cycles later for the next layer, so the six passes of an event end within the two
slots of its fit window. The fitted track is written at the end of the sixth pass.

.. list-table:: Update stages
   :header-rows: 1

   * - Stages
     - Module
     - Work
   * - 1
     - ``gct_kf_lane``
     - Seed or returning context
   * - 2 to 5
     - ``gct_kf_predict`` (``gct_kf_cols5``)
     - Columns of ``P H^T`` and ``S``
   * - 6 to 14
     - ``gct_kf_recip``
     - Determinant, table seed and Newton step, mantissas of ``adj(S)``
   * - 15 to 20
     - ``gct_kf_gain``
     - Entries of ``S^-1``, gain rows and ``w``
   * - 21 to 24
     - ``gct_kf_commit``
     - State, covariance and chi-square

The residual is formed beside the covariance path and meets it in the gain. In the
prompt build it is ready after stage 9 and waits for the reciprocal. The lane
parameter ``NumPar`` selects the five-parameter update of the displaced build
(``gct_kf_update5``), with the records ``fit5_wr_t`` and ``fitted5_t`` as the type
parameters ``fit_in_t`` and ``fit_out_t``. Its residual of step 2b
(``gct_kf_residual5``) has 17 stages and is ready after stage 16, in time for the
products of ``w``. It starts one stage before the thread enters the update, from
the seed or from the state that the commit holds one stage before the ring end.
Its series runs twice, from ``a`` and from ``A`` (``gct_kf_asin``).

The slope ``g`` enters the columns in stage 2, so the five-parameter lane forms it
ahead of the update. Nine front stages lie between the fit input buffer and the
entry. ``gct_kf_slope`` normalizes ``r``, reads its own copy of ``fit_recip``
and takes the Newton step and the product with the slope constant in eight of
them, while the thread waits beside it. The front stages keep the ring and the
thread schedule of the prompt build and only delay every fitted track by 9
cycles. The ``d0`` of the candidates is held in a RAM of its own beside the fit
input buffer, and the start variance of ``d0`` in a table copy of its own, so the
four-parameter lane is unchanged.

Duplicate removal
=================

Duplicate removal (``gct_dup``) contains one row (``gct_dup_row``) per region. A
row reads the 12 fitted tracks of its lane through read port 0 of the fitted-track
buffer, one slot per cycle, and stores the order key, the hit mask and the origins
of each. The order key is the hit-layer count, inverted, followed by the total
chi-square, the seed type and the index, and within a region the smaller key
belongs to the better track. An arriving track is compared with the stored tracks of the
earlier slots, and a pair that shares at least two stubs sets the removal flag of
its worse track.

The buffer page is then read a second time, and row ``r`` compares the tracks of
region ``r - 1`` (modulo the number of regions) with its own 12 stored tracks. In
this neighbour pass a tie of layers and chi-square goes to the lower region
number, which is the neighbour in every row but row 0. A stored track that loses
sets the row's own flag, and a neighbour track that loses sets a flag in the
row's neighbour mask, which the keep stage merges into the flags of region
``r - 1``. With two regions only row 1 runs the neighbour pass, so the pair of
regions is compared once. With one region the second read is left out.

.. list-table:: Phases of the duplicate-removal window
   :header-rows: 1

   * - Phase
     - Work
   * - 1 to 12
     - Reads of slots 0 to 11 for the own pass
   * - 13 to 24
     - Reads of slots 0 to 11 for the neighbour pass
   * - 3 to 26
     - Tracks reach the rows, own pass first
   * - 29
     - Removal flags final
   * - 66
     - Keep mask and removed counts registered

Every row has 12 comparators, which both passes share. Both reads of a page fall
within the event's own window, while the fitter writes other pages. The keep mask
is registered at phase 66, after the formatter has taken the mask of the previous
event and before phase 80.

Spy capture
===========

Spy capture must take up to 49 words in one cycle (a map word, 24 stub words and
24 framing words), and a full event brings 1,848 words in 72 cycles, about 26 words
per cycle. A single-port macro takes one word per cycle, so the raw section cannot
be written as it is sent. The spy keeps the raw words by link instead and puts the
record in its sent order while reading it.

The monitor registers every link word of an enabled link at the port and delays it
by ``LinkDelay`` cycles, so that cycle 0 of an event leaves the delay line in the
cycle of its unpack strobe. The spy registers pass through the same delay, so the
strobe sees the values of cycle 0. Each link has a stub store and a framing store,
and a map store holds the arrival cycle and the valid bits of every cycle with a
word. Every store takes at most one write per cycle, at a pointer that runs on
from event to event. An event records the pointers at its cycle 0, its raw word
count and its map word count in one of two capture slots, chosen by the parity of
its event number. The slot also holds whether the buffer was busy in any cycle
from cycle 0 on. A busy cycle stops the writes of both slots, because neither
event can then be kept with its raw words.

An event occupies at most 72 entries of a store, and the next event writes at
most 17 entries before the early decision frees or keeps the first, so 128
entries hold both. An event kept early keeps its entries until its record has
left, and no capture runs while the buffer is busy.

The sender walks the map words of the kept event. A two-entry queue reads them
ahead from the map store. For each map word the sender reads the stores of the
set valid bits, lowest link first and stub words before framing words, one store
per cycle at that store's own read pointer. The read data pass a 49-way select
into a two-entry output queue, which is filled on credit like the readout FIFO
queue, so a segment leaves without a gap while the stream is ready.

The track section comes from a copy of every output buffer write of the
formatter. From the format window start of an event, the spy writes the words of
that event's page into a track store and the header into a register, when the
buffer is free or holds that event. The formatter writes one word per cycle from
its queue, and a pending header goes ahead of the queued track words. The header
of an event is written in cycle 7 of its window, and its track words from cycle
24 on, in no fixed order, as the ranking pushes them. The ranking pushes the last
track of an event in cycle 68, when up to 33 of its tracks can still wait in the
queue, and the next event's header takes one cycle among them. The last track
word is therefore written as late as cycle 104 of the window, well into the next
event's window and after the readout record, so a segment that reaches the track
section waits until the header and every track word of the event have been
written.

The spy follows the page of a kept record until it holds the header and as many
track words as the readout record counts, and then stops. A record that waits on
a stalled readout stream therefore takes no word of the event that reuses the
page eight events later. The spy also stops at the readout record of an event
that is not kept or that the page rule dropped. Assertions check that every
followed word is written within 104 cycles of its window start, that no word of
the page follows the last counted one, and that no window start reuses a
followed page.

The late decision needs the truncation flags of the header, which are known only
after the formatter window starts. It is therefore taken with the buffer state of
cycle 720 and resolved when the readout record of the event is written. No early
decision falls between the two, so no other decision can see the difference.

Selection state that later decisions need (the rules sampled at cycle 0 and the
tag and every-Nth results) is kept per event in a table of 16 entries indexed by
the event number, and the spy bit of the descriptor is not used.

The readout unit chooses the source of each packet when its first word moves into
the output register. A complete readout record in the FIFO goes first, and
otherwise a spy segment whose segment word is at the head of the spy queue. The
source keeps the stream until the last word of its packet has moved. The output
register marks the last word of a spy record, and its acceptance at the port ends
the busy state of the buffer.
