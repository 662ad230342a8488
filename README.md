# Glencoe-TF

Glencoe-TF is a Level-1 track finder and fitter for a silicon tracker, written in
SystemVerilog for one 450 MHz clock. It takes 24 stub links, covers 8 phi regions,
seeds tracks in eight pairs of barrel layers, extends them into the other layers,
fits them with 8 Kalman lanes and sends up to 64 helices per event on a 128-bit
AXI4-Stream. Every event leaves at a fixed latency of 1,024 cycles. The reference
flow is OpenROAD on ASAP7.

```
 24 links ──> link unpacker ──> stub router ──> stub memories ──┬──> seeding engines
                  │                                              │          │ seeds
                  │ vote, link errors                            └──> projection and match
                  v                                                         │ candidates
 APB <──> constants and control ── windows, table writes ──> every unit    v
                                                             admission ──> Kalman fitter
                                                                 ^              │
                                                     duplicate removal <────────┘
                                                                 │ keep mask
                                                                 v
                   readout stream <── monitor and readout <── output formatter ──> track stream
```

## Features

- Prompt build with the eight seed types 0 to 7 in every region, which gives 64
  seeding engines, each with a 16-seed buffer of its own, and 64 requesters at the
  match arbiter.
- Link framing with CRC-32 and event-tag checks, majority alignment, and per-link
  failure that costs only that link's stubs of the event.
- Router from 24 links to 64 memories with edge-band and z-band copies, four copies
  per memory and cycle with a memory's primary copies ranked first and the ports
  they leave split between the two edge bands, a budget of 32 per event of which
  each edge band takes at most 4, and counted truncation by cause.
- Stub memories of four banks in two copies, with every bank on two
  `fakeregfile_32x46` register files in the ASAP7 build.
- Seeding engines that pair a region's own stubs and the copies of its upper edge
  band, issue the pairs of two primary copies first, and meet a pair issue deadline
  with a fixed-point tracklet pipeline. Triplet engines that confirm a pair of two
  primary copies on an upper-band copy put that triplet behind all others.
- 16 match engines behind a weighted deficit round-robin arbiter counted in passes,
  with per-requester quotas, two grants per cycle from ranks computed once per event,
  and grant counters per seed type (0x0F40 + 4 s, 32 bits, saturating) from which
  the shares can be read in operation. Grant `g` of the 112 grants of an event
  belongs to region `g mod 8`, and each region runs its own round-robin over its seed
  types with its own pointer and credit, so a region never takes another region's
  grants and a grant that its region does not need stays unused.
- Constants check code 4, which refuses a weight set whose grant shares cannot be
  met under saturation within the 14 grants of one region.
- Admission that reads one candidate row of four positions per cycle, which drops
  candidates of the neighbour's stubs alone as guests, merges twins and applies the
  fit quotas per region and seed type.
- Kalman fitter, 8 lanes of 24-stage update pipelines with 24 thread contexts each,
  residuals predicted on the exact circle through an arcsine series, rounded
  prediction and state update, determinant reciprocal from a table and one Newton
  step.
- Duplicate removal within each region and between neighbouring regions, one row of
  comparators per lane, keeping of two tracks that share two stubs the one with
  more layers, then the smaller chi-square. A track found on both sides of a region
  edge is therefore sent once, and a region sends no track without a stub of its
  own.
- Output ranking by pT with per-region and global caps.
- Double-banked constant tables, copied at the units that read them, with swaps at
  event boundaries, saturating counters, and readout records on a second
  AXI4-Stream with a FIFO of its own.
- Spy capture of selected events (by tag, every Nth event, link error or
  truncation), with raw link words kept per link as they arrive and sent in
  segments of at most 64 words between readout records.

The control unit sends every table write on one 44-bit table write bus, and each
unit keeps both banks of the tables that it reads in instances of one table copy
module. The gap reciprocal of each seeding engine and the fit reciprocal of each
Kalman lane sit in register files, and APB read-back comes from the control
unit's own single-port RAM. The default constant set gives match and fit quotas to
seed types 0 to 3 only, so seed types 4 to 7 find tracks once software gives them
quotas.

The top-level parameter `Build` selects the displaced build (`rtl/gct_displaced.f`,
`BUILD_DISPLACED`) from the same RTL. It adds the triplet seed types 8 to 10 with
their triplet engines, 88 requesters at the arbiter, candidates and fits with `d0`
through admission, a five-parameter Kalman fit, duplicate removal and the
formatter, the displaced tables and their defaults, and reads 0x00300B01 from
`BUILD`. It passes its unit and top-level tests against the reference model but
misses its efficiency and fit accuracy targets (section "Release"). The event generator makes
displaced tracks with `--d0-max`.

## Release

This is release 2.0, the prompt build with seed types 0 to 7 in every region, with
the first parts of release 3.0. The `BUILD` register of the prompt build reads
0x00200800 (release 2.0, eight seed types per region, prompt build). Release 1.0
was the same block with seed types 0 and 1 (`BUILD` 0x00100200).

Release 2.0 contains every seed type of the prompt build, the weighted arbiter with
its quotas and weight check, duplicate removal within a region and across
region edges, and the bad-link tests. The efficiency, isolation
and fairness targets of this release are measured by `make measure` and
`make fairness`. The figures of `make measure` in the table below were made at
commit `a16f740`, where all of them were met at full size. That was before the
grants of an event were divided between the regions and before the guest rule
took the position in L1. Of those runs only the efficiency run was repeated, on
the reference model alone, and fairness was measured again with the grants
divided between the regions.

Of release 3.0, spy capture and readout isolation are built and pass their unit
and top-level tests in the prompt build, and the displaced build passes its
top-level tests but one. These parts of release 3.0 are open:

- The displaced build passes 29 of its 30 top-level tests against the reference
  model on seed 1 (`make tb-<test> TB_BUILD=displaced`, commit `b175a1f`), with
  `isolation` failing on its starting condition as listed, but
  misses its targets on the four quick events of `make test`: the chip, equal to
  the model, finds 81.25 % of the tracks in acceptance at commit `92f24ac` (target
  90 %, 84.38 % before the edge-band rules) and gives RMS
  ratios of 1.239, 1.206 and 1.174 for `rinv`, `phi0` and `d0` against the
  double-precision fit (target 1.05). The constants or the arithmetic of the
  displaced build must change before the targets can be met, and the full-size
  runs of `make measure MEAS_BUILD=displaced` were not made. On the reference model
  at full size the displaced build finds 85.56 % of the tracks in acceptance, 12
  tracks fewer than the 85.71 % of commit `3fb2459` on the same events, because a
  lower-band copy forms no pair (verification report, section "Known issues").
- Flooding isolation and fairness at eleven seed types run only in their quick
  forms.
- The triplet engine and four of the five stages of the five-parameter Kalman lane
  are not laid out. Coverage of both builds has not been measured.

These items of release 2.0 are open:

- The arbiter is proved at one region of two requesters and at two regions of two
  requesters each, not at full size.
- No unit with table copies has been laid out.
- At eight seed types one stub memory, duplicate removal at two regions, one match
  lane, one seeding engine and the link unpacker at two links are laid out without
  violations against the fast-corner minimum port delays. The formatter layout failed twice, once out of
  memory in detailed routing and once in detailed placement.
- A flood of a region's edge band changes no pair, seed or candidate of the
  neighbour away from that band, but the tracks that the band's copies add to the
  neighbour take places under its region cap and the 64 tracks of the event
  (architecture manual, section "Edge bands"). It can also take the last places of
  a memory that holds more than 24 of its own stubs, and grants where the match
  quotas exceed a region's 14 grants.
- Duplicate removal keeps one of the two regions' fits of a boundary track, so a
  flood of one region that spoils its fit lets the neighbour send the track
  instead. The quick isolation measurement of `make test` therefore finds changed
  words of other regions in 1 of 4 events for each of its two floods, every track
  still sent once, and is listed as a known failure. The full-size isolation runs
  were not made with these rules.
- A lower-band copy forms no pair, so a boundary track whose seed pairs need one is
  found by neither region where the region below lacks its other layers. A sweep of
  the rules loses 2.2 % of prompt tracks at pT 2 to 2.5 GeV and none above 4.5 GeV,
  and the efficiency events, which start at 3 GeV, do not see it (verification
  report, section "Known issues").
- The default constants give match and fit quotas to seed types 0 to 3 only, so
  the efficiency and isolation figures come from those four types, and the floods
  of seed types 4 to 7 ask the arbiter for nothing.
- `make ci` misses its 45 minutes on two cores. The run on two cores at commit
  `e59504f` took 3,971 s (66 minutes) with 7,893 s of CPU, most of the excess in
  the builds of the two top-level benches.
- `make synth` has not run to its end at eight seed types after two attempts, so
  the whole design has no cell, flop or area figure.
- The table copy proofs (`make eqy-tables`) were not run at this release, because
  no commit of this history holds the gold RTL that they compare against.
- `make fit-split` finds its bit-true fit equal to the chip for 3,880 of 3,957
  tracks, so its chip check fails. The fit accuracy target is met.

The verification report (section "Known issues") lists every open item with its
reason.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one module per file, file lists `gct_prompt.f` and `gct_displaced.f` for the two builds |
| `dv/` | Reference model, unit and top-level testbenches, event generator, mutants |
| `doc/` | Interface specification, architecture, design review, verification report |
| `syn/` | Elaboration, synthesis and OpenROAD configuration |
| `sw/` | Register header |

## Running

The test command that CI calls is

```
make ci
```

It runs `make lint` (Verilator `-Wall` and slang on both builds), `make elab`
(Yosys reads every unit and the top level of both builds and checks for latches,
loops and driver faults), every unit test on seeds 1 and 2 and every top-level test
of both builds with quick measurement runs on seed 1 (`make test`), the SymbiYosys proofs (`make formal`) and the mutants of the units
whose tests pass (`make mutants`), and ends with a line `N passed, M failed`. Tests
that fail for a listed known issue are named in `dv/known_failures.txt` and do not
fail the run. For the efficiency and fit measurements only the verdict of
`measure.py` on a target can be listed, never the bench step that compares the chip
with the reference model on the same events.

Single tests run as `make unit-<name> SEED=<n>` or `make tb-<name> SEED=<n>`, and
`TB_BUILD=displaced` selects the displaced build for a top-level test. These
targets run outside CI:

| Target | What it does |
|---|---|
| `make seeds` | Every unit and top-level test on seeds 1 to 10 |
| `make measure` | Efficiency with the count of boundary tracks sent by two regions, fit accuracy, and isolation with every region and every seed type of region 5 flooded in turn, at full size |
| `make fairness` | Grant shares over 1,000 saturated events for each of four weight sets, read from the grant counters |
| `make measure MEAS_ON=model` | The same measurements on the reference model alone |
| `make fit-split` | Fit accuracy split by arithmetic step, from the event generator's truth |
| `make readout-long SEED=<n>` | The readout isolation test with 200 events on one seed |
| `make spy-long SEED=<n>` | The spy isolation test with 200 events on one seed, every event selected by every rule under readout stalls |
| `make spy-full-long SEED=<n>` | Spy capture of every third event by every rule on 120 events of up to 1,500 pile-up stubs, each kept record sent whole |
| `make swap-tables-long TB_BUILD=displaced` | Constant swaps at each of the 72 slot positions with two banks that differ in every table |
| `make eqy-tables GOLD=<commit>` | eqy proofs that the table copies hold the registers that the units held at the given commit |
| `make meas-fault-check` | A fault planted in the reference model of a copy of the tree, which `dmeas-efficiency` must report as failed and not as a listed known failure |
| `make fit5-check` | Pulls of the double-precision five-parameter fit on displaced tracks of the event generator, the reference for the `d0` accuracy of the displaced build |
| `make coverage-run` | Instrumented tests and the coverage report, failing below 90 % in any file |
| `make bad-link-long` | The nine bad-link tests with 200 events each |
| `make -C syn timing-all` | Synthesis and slow-corner timing of every unit for ASAP7 |
| `make synth` | Synthesis of the whole design at full size, one distinct module at a time, with timing level by level |
| `make -C syn macros` | Register files of the ASAP7 build, per shape |
| `make gate-test GATE_UNIT=<unit>` | `tb-smoke` with the synthesized netlist of one unit in place of its RTL |
| `make -C syn reset-x UNIT=<unit>` | A routed or synthesized netlist from X through reset in Icarus, with every control output checked known |
| `make -C syn pnr UNIT=<module>` | One unit through the OpenROAD flow, ending with its table row |
| `make pnr` | Every unit through the OpenROAD flow in turn |
| `make cases` | Regenerates the committed stub files |

Place and route runs unit by unit from one configuration and one constraint file.
A unit of more than about 40,000 cells is laid out as one element of its array, at
a reduced size or by its sub-modules, and the verification report (section
"Layout") names the module and size of every layout.

The tools are Verilator 5.052, slang 11, Yosys 0.69 with its slang frontend,
SymbiYosys with Yices, eqy, Icarus Verilog 13, Python 3 with NumPy and, for
synthesis and layout, OpenROAD-flow-scripts with ASAP7.

## Measured results

Every figure below was measured on the prompt build with eight seed types at the
commit it names. Figures of release 1.0 are not repeated here, and the verification report
keeps them marked as figures of the two-type build.

| Result | Value | Measured by |
|---|---|---|
| Latency of the first word of every event, TREADY high, commit `a16f740` | 1,024 cycles in every passing top-level run | `make test` |
| Top-level tests equal to the reference model word for word, seed 1, commit `a16f740` | 52 of 52, among them `readout_isolation`, `corner_swap_last_cycle` and `apb_readback_saturated` | `make test` |
| Spy isolation, the same stimulus with spy capture off and the readout stream free, and with every rule on every event and readout stalls of up to 3,301 cycles, 200 events, commit `403c108` | Track stream bit-identical (1,029 track words), 15 spy records sent and 384 selections dropped, every record equal to the link words sent and the track stream | `make spy-long SEED=1` |
| Unit tests passing, seeds 1 and 2, commit `a16f740` | 112 of 112, `cand_buf_t11` among them | `make test` |
| Boundary flood, a region's words with and without a four-fold flood of its neighbour, commit `a16f740` | Equal bit for bit, passed | `make test` (`tb-flood_boundary`) |
| Bad-link isolation, a link of each layer group failing its tag, CRC or framing in every event, 20 events, commit `a16f740` | 9 of 9 passed on seed 1 | `make test` (`tb-bad_link_*`) |
| Bad-link isolation, the same nine tests with 200 events, commit `a16f740` | 9 of 9 passed on seed 1, every word and counter equal with the link's error bit masked | `make bad-link-long` |
| Efficiency, 60 % pile-up (target 98 %), 1,000 events, commit `a16f740` | 98.52 % ± 0.14 % (7,848 of 7,966 tracks in acceptance), met | `make meas-efficiency MEAS_SIZE=full` |
| Boundary tracks sent by two regions, commit `a16f740`, guest rule by the innermost stub | 0 of 7,966 in the efficiency events, 0 of 3,147 in 200 events with a track across every region edge. That rule sends the tracks of `boundary_pileup`, `boundary_port_truncation` and `boundary_outside_band` twice | `meas-efficiency`, `meas-iso-base` with `measure.py duplicates` |
| Efficiency and tracks sent by two regions on the reference model alone, router band classes, pairs from primary and upper-band copies, late triplets, guests without a primary copy and duplicate removal across neighbouring regions, 1,000 events, commit `354c90c` | 98.41 % ± 0.14 % (7,839 of 7,966 tracks in acceptance), met, and 0 of the 7,851 generated tracks sent, sent by two regions | `make meas-efficiency MEAS_ON=model MEAS_SIZE=full` |
| The same for the displaced build, commit `354c90c` | 85.56 % ± 0.39 % (6,782 of 7,927 tracks in acceptance), missed (target 90 %, and 85.71 % on the same events at commit `3fb2459`), and 0 of 6,844 sent by two regions | `make meas-efficiency MEAS_ON=model MEAS_SIZE=full MEAS_BUILD=displaced` |
| Boundary and edge-band tests on seeds 1 to 10, commit `b175a1f` | 300 of 300 runs passed: `flood_edge_band`, `flood_band_interior`, `flood_band_own_stubs`, `flood_far_edge`, `flood_band_places`, `flood_band_guest`, `boundary_no_l1`, `boundary_pileup`, `boundary_port_truncation`, `boundary_outside_band`, `boundary_remote_truncation` and `boundary_l1_across` in both builds, `corner_boundary` and `flood_boundary` in the prompt build, and `boundary_late_triplet`, `boundary_displaced_across`, `boundary_displaced_l1` and `boundary_displaced_pair` in the displaced build | `make tb-<test> SEED=<n>`, with `TB_BUILD=displaced` |
| Fit accuracy, RMS against truth of the chip over that of a double-precision fit (target 1.05), 500 events, commit `a16f740` | 1.012 for `rinv`, 1.015 for `phi0`, 1.000 for `tanl` and `z0` (3,983 tracks), met | `make meas-fit MEAS_SIZE=full` |
| Isolation, each region flooded in turn at four times its budget with stubs that select only its own memories, 200 events each, commit `a16f740` | No track word of another region changed in any of the eight floods, met | `make meas-isolation MEAS_SIZE=full` |
| Isolation, each seed type of region 5 flooded in turn at four times its quota, 200 events each, commit `a16f740` | No track word of another region changed in any of the eight floods, met | `make meas-isolation MEAS_SIZE=full` |
| Fairness, 1,000 saturated events for each of the weight sets 4, 4, 1, 1, 1, 1, 1, 1 (the most unequal set the constants check accepts), 4, 3, 2, 1, 1, 1, 1, 1, 2, 2, 2, 2, 1, 1, 1, 1 and all weights 1, grants divided between the regions, commit `8720d64` | Worst deviation of a share from its weight share 0.00 %, 0.00 %, 0.06 % and 0.00 % (target 5 %), met | `make fairness` |
| Readout isolation, the same stimulus with TREADY of the readout stream always high and with random stalls of up to 5,792 cycles, 200 events, commit `a16f740` | Track stream bit-identical on seeds 1 and 2 (1,077 and 1,071 track words, 150 and 146 records dropped) | `make readout-long SEED=1` and `SEED=2` |
| Formal proofs (router at 2 links, arbiter at one region of 2 requesters and at two regions of 2 requesters each, both with 16 and with 1 match engine, unbounded), commit `79ae433` | 10 of 10 passed | `make formal` |
| Mutants (93 rows), commit `ee27f7c` | 65 killed, 28 proved equivalent by eqy, none waived, no survivor | `make mutants` in `make ci` |
| Timing at 450 MHz, ASAP7 slow corner, before placement, commit `a16f740` | Every unit timed meets it, with worst slack 111.3 ps for control (commit `8c698bd`, after its APB response decode was registered), 401.6 ps for the candidate buffer, 419.5 ps for the match unit with one engine, 439.0 ps for the Kalman lane, 783.5 ps and 723.8 ps for the arbiter at 64 and 88 requesters (commit `7b75323`, grants divided between the regions), 787.5 ps for the monitor, 869.0 ps for the formatter and 1,287.4 ps for one stub memory | `make -C syn timing-<unit>` |
| Timing of spy capture, the monitor with it and the readout unit, commit `dc907c7` | 429.2 ps, 483.9 ps and 539.6 ps of slack at 450 MHz | `make -C syn timing UNIT=<module>` |
| Timing of the router at 450 MHz, ASAP7 slow corner, before placement, commit `f7626c1` | 908.3 ps of slack at full size and 604.7 ps for the slice of one memory (`gct_router_mem`), met | `make -C syn timing-gct_router`, `make -C syn timing UNIT=gct_router_mem` |
| Timing at 450 MHz, ASAP7 slow corner, before placement, of the units that the edge-band rules change | Met, with worst slack 760.1 ps for the router slice of one memory (commit `db96523`), 487.0 ps for one seeding engine and 126.8 ps for one triplet engine (commit `102cf8e`, both on input paths that did not change), 824.7 ps for one admission lane (commit `dcf3823`), 1,064.8 ps for duplicate removal at two regions and 996.9 ps for admission with duplicate removal at eight regions (commit `37b3bb4`). Seeding at one region was last timed at commit `91671c3` (548.6 ps) | `make -C syn timing UNIT=gct_router_mem`, `UNIT=gct_seed_engine`, `UNIT=gct_seed_triplet`, `UNIT=gct_admit_lane`, `UNIT=gct_dup UNIT_PARAMS="NumRegions 2"`, `make -C syn timing-gct_dupr`, `timing-gct_seed` |
| Whole design at full size | Not measured at this release. No run at eight seed types has mapped every class in the machine time available | `make synth` |
| Register files and RAM macros of the ASAP7 build, commit `a16f740` | 1,564: 1,024 32x46 in the stub memory banks, 506 64x64 (the candidate buffers and one gap reciprocal table per seeding engine), 32 128x64 (four fit reciprocal tables per Kalman lane) and two 2048x39 RAMs for table read-back | `make -C syn macros` |
| Layout of one stub memory with its 16 register files at 450 MHz, both corners, commit `f4be64d` | 3,339 cells, 1,913 µm² at 23 % utilization, worst setup slack 988.0 ps at WC, worst hold slack 7.5 ps at BC, no DRC or antenna violations | `make -C syn pnr UNIT=gct_stubmem NUM_CORES=2` |
| Layout of duplicate removal at two regions, both corners, commit `70a857d` | 14,735 cells, 2,373 µm² at 47 % utilization, worst setup slack 935.5 ps at WC, worst hold slack 10.5 ps at BC, no DRC or antenna violations | `make -C syn pnr UNIT=gct_dup NUM_CORES=2` |
| Layout of the link unpacker at two links, both corners, commit `f4be64d` | 11,808 cells, 3,094 µm² at 49 % utilization, worst setup slack 574.5 ps at WC, worst hold slack 3.2 ps at BC, no DRC or antenna violations | `make -C syn pnr UNIT=gct_unpack NUM_CORES=2` |
| Layout of the five-parameter slope stage of the displaced build, both corners, commit `3856fc3` | 9,277 cells and 4 register files, 2,299 µm² at 47 % utilization, worst setup slack 470.3 ps at WC, worst hold slack 6.1 ps at BC, no DRC or antenna violations | `make -C syn pnr UNIT=gct_kf_slope INPUT_MAX_SHARE=0.10 SYNTH_MEMORY_MAX_BITS=8192 NUM_CORES=2` |
| Layout of one match lane (`gct_match_lane`, a sub-module of the match engine), both corners, commit `fdbb610` | 5,818 cells, 668 µm² at 48 % utilization, worst setup slack 943.2 ps at WC, worst hold slack 10.6 ps at BC, no DRC or antenna violations | `make -C syn pnr UNIT=gct_match_lane NUM_CORES=2` |
| Layout of one seeding engine (`gct_seed_engine`, seed type 0) at 450 MHz, both corners, commit `70a857d`, hold repaired with a 30 ps margin | 50,241 cells and one register file, 6,863 µm² at 47 % utilization, worst setup slack 140.9 ps at WC, worst hold slack 12.9 ps at BC, no DRC or antenna violations | `HOLD_SLACK_MARGIN=30 make -C syn pnr UNIT=gct_seed_engine NUM_CORES=4` |
| Layout of the formatter (one lane) | Failed twice, out of memory in detailed routing and in detailed placement (DPL-0036), on RTL of an earlier state of the formatter | `make -C syn pnr UNIT=gct_format` |
| Layout of the other units | Not measured at eight seed types | `make -C syn pnr UNIT=<module>` |
| Line and branch coverage of `rtl/` (target 90 % per file) | Not measured at eight seed types | `make coverage-run` |
| CI on a fresh clone (target 45 minutes on two cores), commit `e59504f` | 3,971 s on two cores (`taskset -c 0,1`), 7,893 s of CPU, 301 passed, 2 failed. The target is missed. The two failures, a bench fault of `ctrl_disp` and a proof file of M18 that could not be read, were mended without an RTL change | `.ci/run` |
| CI on a fresh clone, all eight cores, commit `e1c32fd` | 1,731 s, 11,450 s of CPU, 345 passed, 0 failed, with the measure steps of `dmeas-efficiency` and `dmeas-fit`, `isolation` of the displaced build and `meas-isolation` failed as listed | `.ci/run` |

The verification report gives every figure with its conditions, and its
known-issues list says what is missing or failing.
