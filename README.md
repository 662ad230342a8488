# Glencoe-TF

Glencoe-TF is a Level-1 track finder and fitter for a silicon tracker, written in
SystemVerilog for one 450 MHz clock. It takes 24 stub links, covers 8 phi regions,
seeds tracks in pairs of barrel layers, extends them into the other layers, fits
them with 8 Kalman lanes and sends up to 64 helices per event on a 128-bit
AXI4-Stream. Every event leaves at a fixed latency of 1,024 cycles. The reference
flow is OpenROAD on ASAP7.

```
 24 links ──> link unpacker ──> stub router ──> stub memories ──┬──> seeding engines
                  │                                              │          │ seeds
                  │ vote, link errors                            └──> projection and match
                  v                                                         │ candidates
 APB <──> constants and control ── windows, constants ──> every unit        v
                                                             admission ──> Kalman fitter
                                                                 ^              │
                                                     duplicate removal <────────┘
                                                                 │ keep mask
                                                                 v
                   readout stream <── monitor and readout <── output formatter ──> track stream
```

## Features

- Prompt build with seed types 0 and 1 (L1 and L2, each z half) in every region.
- Link framing with CRC-32 and event-tag checks, majority alignment, and per-link
  failure that costs only that link's stubs of the event.
- Router from 24 links to 64 memories with edge-band and z-band copies, four copies
  per memory and cycle, a budget of 32 per event and counted truncation by cause.
- Seeding engines with a pair issue deadline and a fixed-point tracklet pipeline,
  16-seed buffers.
- 16 match engines behind a weighted deficit round-robin arbiter counted in passes,
  with per-requester quotas and carried state cut to the weight at every event,
  two grants per cycle from ranks computed once per event.
- Admission with guest removal, merging and per-seed-type fit quotas.
- Kalman fitter, 8 lanes of 24-stage update pipelines with 24 thread contexts each,
  residuals predicted on the exact circle through an arcsine series, rounded
  prediction and state update, determinant reciprocal from a table and one Newton
  step.
- Duplicate removal over all pairs, pT ranking with per-region and global caps.
- Double-banked constant tables with swaps at event boundaries, saturating counters,
  readout records on a second AXI4-Stream that never stalls the track path.

The displaced build and spy capture are not built yet.

## Release

This is release 1.0, the prompt build with seed types 0 and 1 in every region.
The `BUILD` register reads 0x00100200 (version 1.0, two seed types per region, prompt build).
The release is closed for timing, layout, coverage and mutants as far as the
table below shows. Every unit and the whole design meet 450 MHz at the slow
corner after synthesis at full size. Eleven units and sub-modules are laid out
without violations, and the stub memories, three stages of the Kalman lane, the
match engine's own logic and the constant banks have no layout, for the reasons
in `doc/verification.rst` (section "Units without a figure"). The efficiency
target of 98 % is missed with two seed types. The eight seed types, the fairness
measurement at the top level and the displaced build belong to the next releases.
`doc/verification.rst` lists what is open under "Known issues".

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one module per file, file list `gct_prompt.f` for the prompt build |
| `dv/` | Reference model, unit and top-level testbenches, event generator, mutants |
| `doc/` | Interface specification, architecture, design review, verification report |
| `syn/` | Elaboration, synthesis and OpenROAD configuration |
| `sw/` | Register header |

## Running

The test command that CI calls is

```
make ci
```

It runs `make lint` (Verilator `-Wall` and slang on the prompt build), `make elab`
(Yosys reads every unit and the top level and checks for latches, loops and driver
faults), every unit and top-level test on seeds 1 and 2 with quick measurement runs
(`make test`), the SymbiYosys proofs (`make formal`) and the mutants of the units
whose tests pass (`make mutants`), and ends with a line `N passed, M failed`. Tests
that fail for a listed known issue are named in `dv/known_failures.txt` and do not
fail the run.

Single tests run as `make unit-<name> SEED=<n>` or `make tb-<name> SEED=<n>`. These
targets run outside CI:

| Target | What it does |
|---|---|
| `make seeds` | Every test on seeds 1 to 10 |
| `make measure` | Efficiency, fit accuracy and isolation at full size (about 50 minutes) |
| `make fit-split` | Fit accuracy split by arithmetic step, from the event generator's truth |
| `make coverage-run` | Instrumented tests and the coverage report, failing below 90 % in any file |
| `make -C syn timing-all` | Synthesis and slow-corner timing of every unit for ASAP7 |
| `make synth` | Synthesis of the whole design at full size, one distinct module at a time, with timing level by level |
| `make gate-test GATE_UNIT=<unit>` | `tb-smoke` with the synthesized netlist of one unit in place of its RTL |
| `make -C syn boundary` | Every unit's outputs traced to registers on a generic netlist of the unit alone |
| `make -C syn reset-x UNIT=<unit>` | A routed or synthesized netlist from X through reset in Icarus, with every control output checked known |
| `make bad-link-long` | The nine bad-link tests with 200 events each |
| `make -C syn pnr UNIT=<module>` | One unit through the OpenROAD flow, ending with its table row |
| `make pnr` | Every unit through the OpenROAD flow in turn |
| `make -C syn macros` | Register files of the ASAP7 build, per shape |
| `make cases` | Regenerates the committed stub files |

The tools are Verilator 5.052, slang 11, Yosys 0.69 with its slang frontend,
SymbiYosys with Boolector, eqy, Python 3 with NumPy and, for synthesis and layout,
OpenROAD-flow-scripts with ASAP7.

## Measured results

| Result | Value | Measured by |
|---|---|---|
| Latency of the first word of every event, TREADY high | 1,024 cycles | `make tb-random` and the other top-level tests |
| Top-level tests equal to the reference model word for word, seeds 1 and 2 | 46 of 46 | `make test` |
| Corner tests against rules written from the specification without the model | 5 of 5 | `make tb-corner_<name>` |
| Top-level tests on seeds 3 to 10, commit `a6e3bfd` | 280 of 280, the 35 tests of that commit | `make tb-<test> SEED=<n>` |
| Register, limit and stream tests added since, seeds 1 to 10, before the outputs were registered | 100 of 110; `tb-run_restart` failed on every seed until the specification settled when a new alignment may start, and two tests were then changed to the two wait states of counter accesses | `make tb-<test> SEED=<n>` |
| Unit tests passing, seeds 1 and 2 | 42 of 42 | `make test` |
| Bad-link isolation, a link of each layer group failing its tag, CRC or framing in every event | track stream, readout records and counters equal to those of a run in which the link sends empty frames, its error bit aside, with the bit set and the cause counter rising in every event: 18 of 18 runs of 20 events on seeds 1 and 2, 9 of 9 runs of 200 events | `make test` (`tb-bad_link_*`), `make bad-link-long` |
| Formal proofs (router at 2 links, arbiter at 2 requesters with 16 and with 1 match engine, unbounded) | 3 of 3 proved, every cover reached | `make formal` |
| Efficiency, 60 % pile-up (target 98 %) | 95.3 %, missed | `make measure` |
| Fit accuracy, RMS against truth of the chip over that of a double-precision fit, 500 events (target 1.05) | rinv 1.010, phi0 1.014, tanl 1.000, z0 1.000, all met | `make measure` (`meas-fit`) |
| Fit accuracy split by arithmetic step | the truncating state update carried the excess, and the Python fit from the specification equals the chip on 3,957 of 3,957 tracks | `make fit-split` |
| Isolation, one region or seed type flooded at four times its budget, 200 events | no bit of another region changed | `make measure` |
| Arbiter shares under saturation, 1,000 events | equal to the weights | `make unit-arb_sat` |
| Mutants (59 rows) | 42 killed, 10 proved equivalent by eqy, 2 waived, 5 equivalent survivors listed, at commit `7f5421c` | `make mutants` |
| Timing of every unit at 450 MHz, ASAP7 slow corner, before placement | every unit met, worst slack 215 ps (`gct_ctrl`), arbiter 656, 479 and 590 ps at 16, 64 and 88 requesters, commit `b2f4540` | `make -C syn timing-all` |
| Layout at 450 MHz, both corners | eleven units and sub-modules routed without DRC, antenna, setup or hold violations (table above), worst setup slack 178.4 ps at WC and worst hold slack 5.4 ps at BC; the stub memories, three stages of the Kalman lane, the match engine's own logic and the constant banks not laid out | `make -C syn pnr UNIT=<module>` |
| Whole design at full size, before buffering, commit `0dd9ec6` | 12,530,267 cells, 1,647,131 flops, 530 register files, 1,719,062 µm²; all 71 distinct modules timed at the slow corner, worst slack 155.9 ps (APB response), 615.8 ps between registers at the top level, every unit output registered | `make synth` |
| Synthesized netlists in place of the RTL | `tb-smoke` passes with the formatter, the link unpacker or the monitor as a netlist of commit `01a37bc` | `make gate-test GATE_UNIT=<unit>` |
| Netlists from X through reset | control outputs known for the synthesized control, unpacker, admission and duplicate removal, monitor and formatter of commit `01a37bc`, and for the routed unpacker, router and sequencer | `make -C syn reset-x UNIT=<unit>` |
| Line and branch coverage of `rtl/` (target 90 % per file), commit `695f61b` | 100 % (812 of 812) and 99.4 % (720 of 724) in total, every file at 90 % or more, lowest `gct_match_arb.sv` branches at 94.9 % | `make coverage-run` |
| CI (`.ci/run`) on a fresh clone | 713 s on eight cores shared with three layouts, 199 passed, 0 failed, at commit `b50200e` | `.ci/run` |
| CI on two cores (target 45 minutes) | 1,812 s, 242 passed, 0 failed, at commit `9492e44`, with layouts and builds running on the other cores | `taskset -c 0,1 .ci/run` |
| Register files of the ASAP7 build | 530, of which 312 are 32x46 in the candidate buffers at 50 % fill and 218 are 64x64 | `make -C syn macros` |

### Units

Worst setup slack at 450 MHz in picoseconds. Synthesis is at full size at the slow
corner before placement (`make synth`), layout at the slow corner (WC) for setup
and the fast corner (BC) for hold (`make -C syn pnr UNIT=<module>`), every layout
without DRC or antenna violations.

| Unit | Synthesis | Layout, module and size | Setup WC | Hold BC |
|---|---|---|---|---|
| Control and constants | 155.9 | sequencer `gct_seq` | 496.8 | 13.4 |
| Link unpacker | 619.0 | `gct_unpack`, 2 links | 688.5 | 7.9 |
| Stub router | 1,025.4 | `gct_router`, 2 links, 1 region | 862.8 | 8.4 |
| Stub memories | 1,112.8 | none, about 18 GB needed for one memory | | |
| Seeding | 489.9 | one engine `gct_seed_engine` / tracklet pipeline `gct_seed_calc` | 190.0 / 534.8 | 8.7 / 9.9 |
| Projection and match | 652.2 | one match lane `gct_match_lane` | 937.6 | 30.3 |
| Admission and duplicate removal | 1,188.8 | one admission lane `gct_admit_lane` / `gct_dup`, 2 regions | 1,069.8 / 922.2 | 10.1 / 7.6 |
| Kalman fitter | 465.4 | prediction stage `gct_kf_predict` | 178.4 | 9.4 |
| Output formatter | 864.3 | `gct_format`, 1 lane | 586.0 | 10.9 |
| Monitor and readout | 773.3 | `gct_monitor`, 1 link, 1 region | 709.5 | 5.4 |

The 155.9 ps of the control unit is the APB response, combinational by design. The
synthesis figures are from commit `0dd9ec6`. Each layout names its commit in
`doc/verification.rst` (section "Layout results"), and the link unpacker,
duplicate removal and the formatter have had their outputs registered since their
layouts, which were not run again. The units without a full layout and the reasons
are in the section "Units without a figure".

`doc/verification.rst` gives every figure with its conditions, and its
known-issues list says what is missing or failing.
