=============
Design review
=============

The plan of the block was reviewed before design work by engineers who had no
part in it and worked from the requirements and the plan alone. They traced
concrete cases through the plan (operations meeting on the same state, full
queues, errors and resets in mid-operation) and recomputed its budgets. A
second review of the revised plan added the last five rows. Every fault below
was shown with a failing case, and the plan was changed before the RTL was
written. The last column names the test or run that covers the case, or says
that none exists yet.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A link sends 70 stubs and a trailer with a bad CRC in cycle 71. The router has already routed the first stubs before the verdict, and a stub of cycle 70 lands after seeding has read the page count.
     - High
     - Each window starts a fixed offset after the previous one, after the previous step's drain and the CRC verdict of a trailer in cycle 71. The offsets come out of the idle slots and are listed in the schedule table of the interface specification.
     - Unit test ``unpack`` (CRC error in the last word of a full link). Top-level tests ``crc_last_word`` and ``last_cycle_stub``.
   * - A full event is still being sent when the event eight slots later wants the same page of an eight-page output buffer, so the later event is dropped with TREADY high.
     - High
     - The output buffer has eight pages where the schedule needs six, and the drop rule tests the page at a fixed cycle.
     - Unit test ``format`` (back-to-back full events, backpressure). Top-level test ``backpressure``.
   * - A bit error raises a header on one link ten cycles early. The block aligns to it and every link fails framing from then on. A wrong tag on the link that sets the expected tag fails the other 23.
     - High
     - Alignment needs a configurable majority of enabled links with one tag in one cycle, the event tag is the majority tag, a link that disagrees fails alone, and sustained loss of alignment raises a sticky status.
     - Unit tests ``unpack`` (vote with a spurious header, wrong tag on the lowest link) and ``ctrl_seq``. Top-level test ``spurious_header``.
   * - Flooding one region moves the carried round-robin pointer, so ties broken by grant order change another region's output in the next event.
     - High
     - Canonical IDs (region, seed type, seed index) break every tie. Candidates are stored at canonical positions and admission works per region in canonical order.
     - Unit test ``match`` (candidate positions independent of grant order). Top-level test ``isolation`` (equal words of one event after a region flood and after a quiet event). The isolation measurement does not exist yet.
   * - A boundary track's copy in one region beats the copy in the neighbor. Truncating the first region's copy of the boundary stubs moves the track to the neighbor's output.
     - High
     - Every stub copy carries a primary flag. A candidate whose innermost stub is a secondary copy is a guest and is dropped at admission.
     - Unit test ``admit`` (guests). Top-level test ``boundary``.
   * - Software writes the shadow bank of a table while two interleaved events use both banks in the fitter.
     - High
     - Every consumer reads both banks with the bank bit of its own event. Writes reach only a bank that no event in flight carries.
     - Unit tests ``ctrl_swap`` and ``kf`` (two interleaved events with different banks). Top-level tests ``swap_last_cycle`` and ``swap_first_cycle``.
   * - Inner stubs 10 to 18 each have five compatible outer stubs. A count limit keeps pairs that the pipeline cannot issue in time.
     - Medium
     - The pair limit is an issue deadline, stated as a recurrence on issue cycles that the reference model computes.
     - Unit test ``seed`` (pairs concentrated on late inner stubs).
   * - A thread finishes its last update after duplicate removal has started, and no store holds the fitted tracks until the formatter needs them.
     - Medium
     - A fitted-track buffer holds the tracks, and duplicate removal starts after the fitter's drain.
     - Unit test ``kf``. Top-level test ``random``.
   * - One track crossing six layers gives several seeds, so 112 seeds and 96 fits return about 16 distinct tracks.
     - High
     - A match pass carries up to four seeds of one requester (448 seeds per event), and admission drops guests and merges candidates with identical stub sets before the fit.
     - Unit test ``admit`` (merges). Top-level tests ``central_track`` and ``merges`` (40 chains seeded in both halves give at least 40 tracks). The efficiency run does not exist yet.
   * - With unequal weights in the displaced build one round of grants exceeds the grant window, so the stated bound cannot hold.
     - Medium
     - The bound is one round of all requesters at two grants per cycle, and the constants check rejects a weight set whose round does not fit.
     - Unit tests ``arb`` (bound assertion and cover) and ``ctrl_swap`` (check code 2).
   * - Header and trailer in band leave 70 stubs per link, so a full event holds 1,680 stubs and a link with 71 stubs fails.
     - Medium
     - A framing word beside each stub word carries the header and the trailer, so a frame holds 72 stubs.
     - Unit test ``unpack`` (72 stubs with the trailer in the last stub's cycle). Top-level tests ``full_links`` and ``last_cycle_stub``.
   * - The displaced build needs 11 times 16 candidate positions per region, more than admission can read at one position per cycle before the page is reused.
     - High
     - The candidate buffer has 16 positions per seed type. Admission must read all positions within 48 cycles, so the displaced build needs four positions per cycle.
     - None. The displaced build is not built, and the prompt build reads its 32 positions at one per cycle, so the case cannot arise.
   * - Eight-seed buffers cap every seed type at one eighth of the passes, so unequal weights cannot reach their shares.
     - High
     - Seed buffers hold 16 seeds, so a seed type with a high weight stays backlogged for the whole window.
     - Unit test ``arb_sat`` (shares under saturation with unequal weights).
   * - One busy seed type fills its region's fit quota and removes the tracks of another seed type of the same region.
     - High
     - Fit quotas are given per region and seed type, each with its own thread slots.
     - Unit test ``admit`` (per-type quotas).
   * - A short candidate of a later event finishes early and is written into the fitted-track page that the formatter is still reading.
     - High
     - The fitted-track buffer has four pages, and every thread writes its result only after its sixth pass.
     - Unit test ``kf``. Top-level test ``random``.
   * - With deficits counted in seeds, a grant smaller than four seeds either wastes passes or delays the requester past the bound.
     - Medium
     - Weights and credits are counted in passes. A grant always carries up to four seeds within the quota.
     - Unit test ``arb``.
