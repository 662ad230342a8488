=============
Design review
=============

The plan of the block was reviewed before design work by engineers who had no
part in it and worked from the requirements and the plan alone. They traced
concrete cases through the plan (operations meeting on the same state, full
queues, errors and resets in mid-operation) and recomputed its budgets. A
second review of the revised plan added the next five rows. A third review, of
the plan for eight seed types, the stub memories on register files, the constant
tables at their consumers, the displaced build and spy capture, added the last
five rows, and the row on weight shares was found while the eight-type build was
planned. Every fault below was shown with a failing case, and the plan was
changed before the RTL was written. The last column names the test or run that covers the case, or says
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
     - Unit test ``match`` (candidate positions independent of grant order). Top-level test ``isolation`` (equal words of one event after a region flood and after a quiet event). Isolation measurement ``meas-isolation``, which compares every other region bit for bit with region 2 and seed type 0 of region 5 flooded in ``make test``, and with every region and every seed type of region 5 flooded in turn in ``make measure``.
   * - A boundary track's copy in one region beats the copy in the neighbor. Truncating the first region's copy of the boundary stubs moves the track to the neighbor's output.
     - High
     - Every stub copy carries a primary flag. A candidate whose L1 stub is a secondary copy, or that has no L1 stub and projects into L1 outside its region, is a guest and is dropped at admission.
     - Unit test ``admit`` (guests). Top-level tests ``boundary``, ``corner_boundary`` (guests counted, each chain sent once by its home region) and ``flood_boundary``. ``meas-isolation`` (a track across every region edge in every event).
   * - Software writes the shadow bank of a table while two interleaved events use both banks in the fitter.
     - High
     - Every consumer reads both banks with the bank bit of its own event. Writes reach only a bank that no event in flight carries.
     - Unit tests ``ctrl_swap`` and ``kf`` (two interleaved events with different banks). Top-level tests ``swap_last_cycle``, ``swap_first_cycle`` and ``apb_readback_saturated``.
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
     - Unit test ``admit`` (merges). Top-level tests ``central_track`` and ``merges`` (40 chains seeded in both halves give at least 40 tracks). Efficiency measurement ``meas-efficiency`` (60 % pile-up, ``make measure``).
   * - With unequal weights in the displaced build one round of grants exceeds the grant window, so the stated bound cannot hold.
     - Medium
     - The bound is one round of all requesters at two grants per cycle, and the constants check rejects a weight set whose round does not fit.
     - Unit tests ``arb`` (bound assertion and cover) and ``ctrl_swap`` (check code 2). Top-level test ``const_check`` (``NumRegions * sum(weight)`` of 112 and 128). Proofs ``arb_prove`` and ``arb_provecarry`` of the bound at two requesters (``make formal``).
   * - Header and trailer in band leave 70 stubs per link, so a full event holds 1,680 stubs and a link with 71 stubs fails.
     - Medium
     - A framing word beside each stub word carries the header and the trailer, so a frame holds 72 stubs.
     - Unit test ``unpack`` (72 stubs with the trailer in the last stub's cycle). Top-level tests ``full_links`` and ``last_cycle_stub``.
   * - The displaced build needs 11 times 16 candidate positions per region, more than admission can read at one position per cycle before the page is reused.
     - High
     - The candidate buffer has 16 positions per seed type and is read one row of four positions per cycle, 128 positions in 32 cycles with eight seed types and 176 in 44 with eleven. Admission decides a row with the outcome of the one-at-a-time rule.
     - Unit tests ``admit`` (merges within a row, across rows and all 128 positions against the model) and ``cand_buf`` (row reads at eight seed types).
   * - Eight-seed buffers cap every seed type at one eighth of the passes, so unequal weights cannot reach their shares.
     - High
     - Seed buffers hold 16 seeds, so a seed type with a high weight stays backlogged for the whole window.
     - Unit test ``arb_sat`` (shares under saturation with four weight sets at eight seed types). Top-level test ``fairness_quick``. Fairness measurement ``make fairness`` (1,000 saturated events for each of four weight sets, shares read from the grant counters).
   * - One busy seed type fills its region's fit quota and removes the tracks of another seed type of the same region.
     - High
     - Fit quotas are given per region and seed type, each with its own thread slots.
     - Unit test ``admit`` (per-type quotas at eight seed types). Top-level test ``limits`` (events at and one over a fit quota).
   * - A short candidate of a later event finishes early and is written into the fitted-track page that the formatter is still reading.
     - High
     - The fitted-track buffer has four pages, and every thread writes its result only after its sixth pass.
     - Unit test ``kf``. Top-level test ``random``.
   * - With deficits counted in seeds, a grant smaller than four seeds either wastes passes or delays the requester past the bound.
     - Medium
     - Weights and credits are counted in passes. A grant always carries up to four seeds within the quota.
     - Unit test ``arb``.
   * - With eight seed types and weights (3,1,1,1,1,1,1,1), the round is 80 grants and a type-0 requester is visited twice in some events. It has only four passes of seeds, runs dry, and the share of type 0 falls 13 % below its weight.
     - High
     - The constants check refuses, with code 4, every weight set under which a requester with a full seed buffer could be granted more than four passes in one event. With eight seed types and the 14 grants of a region that allows weights up to 2, up to 3 when the weights sum to 13, and up to 4 when they sum to 14.
     - Unit tests ``ctrl_swap`` and ``model`` (accepted and refused weight sets at the edges) and ``arb_sat``. Top-level tests ``const_check``, ``grant_counters`` (weights 4, 4 and six 1 granted exactly in every event) and ``fairness_quick``. Fairness measurement ``make fairness``.
   * - A track crosses from region A into region B with all six stubs in the edge band and its L1 stub primary in A. A flood of region B truncates B's copy of the L1 stub, so B's seed-type-2 candidate (L2 to L6) becomes home, shares five stubs with A's track and removes it with a smaller chi-square. Region A's output changes.
     - High
     - A track is removed only by a track of its own region. Boundary duplicates are removed by ownership, through the guest rule at admission, which takes the track's position in L1 from the L1 stub or from the projection into L1, so each region decides from its own candidates.
     - Unit tests ``dup`` (boundary copies) and ``model`` (the flooded boundary chain). Top-level test ``flood_boundary`` (region A's words equal with and without the flood). ``meas-isolation`` and ``meas-efficiency``.
   * - With back-to-back saturated events every Kalman lane reads its copy of the fit reciprocal table in every cycle, so an APB read of that table must either wait as long as traffic runs or take the port and change a fit.
     - High
     - The control unit keeps its own copy of every table in a single-port RAM written by the same APB access, and APB reads are served from it. The copies at the consumers are written only.
     - Top-level test ``apb_readback_saturated`` (both banks written and every entry read back while saturated events run, outputs equal to the model).
   * - A spy selection by a truncation found at admission or at the output cap comes after the link buffers have been overwritten with the raw words of a later event.
     - High
     - Raw words are taken into the spy buffer as they arrive and kept only when the event is selected by the end of its frames. A later verdict selects the output words and counts only.
     - Unit test ``spy`` (raw words of events selected early against the stimulus, truncation and page-drop selections kept late with the track section and counts only, early and late busy drops, a size drop and a reset in mid-traffic).
   * - A candidate of seed type 0 refused by its fit quota merges its twin of seed type 2, although type 2 has quota left.
     - Low. Admission already merges only into admitted candidates.
     - None beyond stating it in the plan and the specification.
     - Unit test ``admit`` (twins of two seed types with one quota full).
   * - Two grants of one region in one cycle write eight candidate positions, more than one write per cycle of a register file.
     - Low. The candidate buffer already queues the second row of a cycle.
     - The queue holds 16 rows with eight seed types, and every queued row is written before admission reads the page. With eleven seed types each page has a bank of its own and admission reads a region's rows one cycle later, so a queued row of an event is written before its page is read.
     - Unit tests ``cand_buf`` (the queue filled to 16 of 16 at eight seed types) and ``cand_buf_t11`` (queued rows at eleven seed types, with the assertions on the queue).

Spy capture RTL
===============

The faults below were found in the spy capture RTL after it was written, and the
RTL was fixed.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - An event is kept by the spy, and the formatter writes its last track word in or after the cycle in which the next event's format window starts. The spy stops following the page soon after that start and misses the copy of the write, so the record waits for that word forever and the spy buffer stays busy.
     - High
     - The spy follows the page of the kept event until it holds the header and as many track words as the readout record counts. The spy bench writes the last words of an event as late as cycle 104 of its window, as the formatter can.
     - Unit test ``spy`` (last output words of an event up to cycle 104 of its window, in the next event's window).

Isolation and edge bands
========================

The faults below were found in the built block with match quotas on every seed
type, with boundary tracks that lose their L1 stub, with a flood placed in an
edge band and with displaced boundary tracks. The first seven rows were answered
one by one, by a guest rule that decided in each region which region owns a
track. The next five rows were found in the block built that way, and they showed
that a region cannot decide ownership without the other region's view of the
track, and that a region's two edge bands shared its copy places and its pair
order. The plan was then changed as a whole: the router ranks and limits the
copies of each edge band apart, a seeding engine pairs the primary and upper-band
copies only, a candidate is a guest only when none of its stubs is a primary copy,
and duplicate removal compares the tracks of neighbouring regions. The fix column
gives the mechanism of the current plan for every row. That plan was reviewed
again with concrete cases, and the rows after the first twelve are its findings.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Match quota 8 for seed types 4 to 7 in every region, which the constants check accepts. A flood of region A asks for its full quotas, the event needs more than 112 passes, and the shared grant limit cuts requesters of other regions.
     - High
     - The 112 grants of an event are divided between the regions, 14 at eight regions, and every region runs its own deficit round-robin with its own pointer and credit. A grant that its region does not need stays unused.
     - Unit tests ``arb``, ``arb_n2``, ``arb_sat``, ``arb_swap``, ``arb_t11``, ``model``. Proofs of ``make formal`` at one and two regions. Top-level test ``quota_flood``, both builds.
   * - A track crosses from region 7 into region 0 between L1 and L2. Region 0 seeds it from L2 and L3, misses the copy of the L1 stub in its windows, and its candidate has a home innermost stub, so both regions send the track. The same follows when port truncation refuses the copy of the L1 stub, or when the L1 stub lies outside the neighbour's edge band.
     - High
     - Both regions fit the track, and duplicate removal, which compares the tracks of neighbouring regions, keeps the one with more layers where the two share at least two stubs.
     - Unit tests ``dup``, ``dupr_n2``, ``dupr_n8``, ``model``. Top-level tests ``boundary_pileup``, ``boundary_port_truncation``, ``boundary_outside_band``, both builds.
   * - Region A's upper edge band is flooded with 128 stubs for each of its memories. Their copies take the write ports and the budget of region A + 1's memories, whose own later stubs are truncated, and they form pairs and take seed buffer positions there. The tracks of A + 1 change.
     - High
     - The router ranks a memory's primary copies ahead of the band copies in each arrival cycle and stores at most 4 copies of each edge band per memory and event, so the flood truncates none of A + 1's own stubs while A + 1 holds at most 24 per memory. The flooded band is the lower band of A + 1, whose copies form no pair, and a candidate of its copies alone is a guest.
     - Unit tests ``router``, ``seed``, ``seed_types``, ``seed_triplet``, ``admit``, ``model`` and the router proof. Top-level tests ``flood_band_own_stubs``, ``flood_band_interior`` and ``flood_edge_band``, both builds.
   * - In the displaced build a track of ``d0`` = 3.5 mm crosses from region 0 at L1 into region 7. Region 7 seeds it as a pair of type 2, which assumes ``d0 = 0``, and its projection into L1 misses the copy of the L1 stub, while region 0 keeps the track on its primary L1 stub. Both regions send it.
     - Medium
     - Duplicate removal across neighbouring regions removes the fit with fewer layers where the two share at least two stubs.
     - Unit tests ``dup``, ``model``. Top-level tests ``boundary_displaced_pair`` and ``boundary_displaced_l1``, displaced build.
   * - Region 2 holds two L2 stubs at local phi 20 and 40, in its lower edge band, at lower addresses than the L2 stub of a track at local phi 8000 with hits in L2 to L6, and region 1's upper edge band is flooded with 128 L3 stubs, of which region 2 stores copies. The seeding engine of type 3 pairs the two edge stubs with the copies first, fills its seed buffer and loses the track.
     - High
     - The seeding engines visit the primary inner copies with the primary outer copies first, so the pairs of two primary copies keep their issue cycles and seed buffer positions whatever copies the memories hold. The copies of region 1 lie in region 2's lower band and form no pair.
     - Unit tests ``seed``, ``seed_triplet``, ``model``. Top-level tests ``flood_band_interior`` and ``flood_edge_band``, both builds.
   * - A track crosses from region 7 into region 0 inward of L2 and has no L1 stub. Its L2 to L6 stubs lie in region 7 at local phi 16323 to 15656, inside its upper edge band, so region 0 holds copies of all of them, and its projection into L1 lies in region 0. Each region takes its candidates as guests and the track is lost.
     - Medium
     - Region 0's candidates hold no primary copy and are guests. Region 7's candidates hold its own stubs and are admitted, since the projection into L1 no longer decides anything.
     - Unit tests ``admit``, ``model``. Top-level test ``boundary_no_l1``, both builds.
   * - In the displaced build a track has its L1 stub in region 7 at local phi 16351 and its L2 to L6 stubs in region 0 at local phi 181 to 1101. Region 7 sends it from its primary L1 stub as a triplet of type 8. Region 0 seeds it as a pair of type 3, which assumes ``d0 = 0``, so the pair's projection into L1 misses the copy of the L1 stub, and region 0 sends the track too.
     - Medium
     - Duplicate removal across neighbouring regions, as in the fourth row.
     - Unit tests ``dup``, ``model``. Top-level tests ``boundary_displaced_l1`` and ``boundary_displaced_pair``, displaced build.
   * - A track without an L1 stub has its L2 stub in region 0 at local phi 39 and its L3 to L6 stubs in region 7's upper edge band. Region 0 also holds three L2 stubs at local phi 15,916 to 15,956, and region 1's lower edge band is flooded with 128 L3 stubs. In region 0 the pairs of those L2 stubs with the flood's copies fill the seed buffer of type 2 ahead of the track's pair of the other band, and the track is lost or sent under another ID.
     - High
     - A seeding engine pairs no lower-band copy, so the track is seeded in region 7, from its own stubs and the copy of the L2 stub in its upper band, and the flood of region 1 reaches region 0's upper band only.
     - Unit tests ``seed``, ``seed_types``, ``model``. Top-level test ``flood_far_edge``, both builds.
   * - The same track alone, and with the flood, of which region 0's L3 memory stores 8 copies before the track's L3 copy arrives. The secondary limit of 8 per memory and event, shared by both bands, refuses the track's copy.
     - High
     - Each edge band of a memory has its own limit of 4 copies per event and its own share of the write ports that the primary copies leave.
     - Unit test ``router`` and the router proof. Top-level test ``flood_band_places``, both builds.
   * - The track lies entirely in region 7's upper edge band and is sent by region 0, which owns its position in L1 but holds its stubs as copies alone. A flood of L1 stubs in region 1's lower edge band makes the router refuse a copy in region 0, whose refusal bit then makes the track a guest, and the track is lost. An unrelated port truncation in region 0 loses it too.
     - High
     - No refusal bit. A candidate without a primary copy is always a guest, and region 7 sends the track from its own stubs.
     - Unit tests ``admit``, ``model``. Top-level tests ``flood_band_guest`` and ``boundary_remote_truncation``, both builds.
   * - In the displaced build a track of about 4 mm of ``d0`` has L1 to L4 in region 3 and L5 and L6 in region 4. Region 3's pair of L3 and L4, two primary copies, may take only a primary third stub, and region 4 holds no copy of L1 or L2. No region forms a candidate.
     - High
     - A pair of two primary copies whose window holds no primary third stub takes an upper-band copy, and the late triplet enters the seed buffer after every other triplet of the event, at most 4 of them, so it moves no seed of the region's own stubs.
     - Unit test ``seed_triplet``, ``model``. Top-level test ``boundary_late_triplet``, displaced build.
   * - A track has its L1 stub in region 3 at local phi 151 and its L2 to L6 stubs in region 2 at local phi 16,142 down to 13,849. Region 2 takes its candidates as guests because they hold the copy of the L1 stub, and region 3 holds copies of L2 and L3 alone and forms no candidate, so the track is lost. A displaced track across the same kind of edge is lost in the same way.
     - High
     - Region 2's candidates hold primary copies and are admitted, and no region decides that the other owns the track.
     - Unit tests ``admit``, ``model``. Top-level tests ``boundary_l1_across``, both builds, and ``boundary_displaced_across``, displaced build.
   * - A prompt track of pT 2.48 GeV has L1 and L2 in region 3 at local phi 15,270 and 15,871 and L3 to L6 in region 4 at 185 to 3,016. Region 3 matches one projection layer with each seed type, and region 4 holds its L2 stub only as a lower-band copy, which forms no pair. No region forms a candidate. Displaced tracks of pT 3 to 5 GeV are lost in the same way.
     - High
     - None in this plan. Pairing the lower band again needs fixed shares of the issue cycles and seed positions for the two bands. Listed in the verification report, section "Known issues".
     - None. The efficiency events draw pT from 3 GeV.
   * - Region 5 is flooded with 128 L3 stubs, four of them in its lower edge band in cycles 0 and 1, and region 4 holds 29 L3 stubs of its own, the last of them an interior track's. The four band copies take places first, and the track's stub is refused as budget truncation.
     - High
     - None in this plan. The band limits keep a memory's own stubs while it holds at most 24. Listed in the known issues.
     - None.
   * - Match quotas of 16 for seed types 0 to 3 in region 4, which the constants check accepts. A flood of region 5 adds 12 seeds on region 4's upper band, its requesters ask for 15 passes against 14 grants, and a pass of seeds of two primary copies is cut.
     - High
     - None in this plan. The default quotas need exactly the 14 grants of a region. Listed in the known issues.
     - None.
   * - Region 4 sends 8 interior tracks under a region cap of 8, and a flood of region 5 adds a track of a primary L2 stub near the upper edge and the flood's copies, which ranks ahead and drops the eighth interior track.
     - Medium
     - None in this plan. Listed in the known issues.
     - None.
   * - Three primary copies and one upper-band copy reach a memory in one cycle. The lower band may take the free port, the upper band none, and the upper-band copy is refused with a port unused.
     - Low
     - None in this plan. Listed in the known issues.
     - Unit test ``router`` (band shares of the ports).
   * - Two tracks share five stubs, one of 6 layers and chi-square 40 and one of 5 layers and chi-square 10. Keeping the best chi-square keeps the shorter fit.
     - Low
     - The layer count is compared first, because a total chi-square grows with the number of layers, and the deviation from the requirement's wording is listed in the known issues.
     - Unit tests ``dup``, ``dupr_n8``.
