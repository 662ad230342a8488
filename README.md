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

No release has been declared. The prompt build with seed types 0 and 1 is the
candidate for release 1.0. It runs end to end and meets timing unit by unit before
placement, but only two of its units are laid out, so it is not yet closed for
layout. `doc/verification.rst` lists what is open under "Known issues".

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
| Top-level tests equal to the reference model, word for word | 20 of 20 | `make test` |
| Unit tests passing | 40 of 40 | `make test` |
| Formal proofs (router at 2 links, arbiter at 2 requesters, unbounded) | 2 of 2 proved, 11 covers reached | `make formal` |
| Efficiency, 60 % pile-up (target 98 %) | 95.3 %, missed | `make measure` |
| Fit accuracy, RMS against truth of the chip over that of a double-precision fit, 500 events (target 1.05) | rinv 1.010, phi0 1.014, tanl 1.000, z0 1.000, all met | `make measure` (`meas-fit`) |
| Fit accuracy split by arithmetic step | the truncating state update carried the excess, and the Python fit from the specification equals the chip on 3,957 of 3,957 tracks | `make fit-split` |
| Isolation, one region or seed type flooded at four times its budget | no bit of another region changed | `make measure` |
| Arbiter shares under saturation, 1,000 events | equal to the weights | `make unit-arb_sat` |
| Mutants | 18 of 30 killed, 8 proved equivalent by eqy, 2 waived, 2 listed as known issues | `make mutants` |
| Layout of the tracklet pipeline (`gct_seed_calc`), the only unit laid out | fmax 594 MHz at the slow corner, 16 hold violations at the fast corner | `make -C syn pnr UNIT=gct_seed_calc` |
| Line and branch coverage of `rtl/`, total (target 90 % per file) | 98.8 % and 99.1 %, three files below 90 % | `make test COVERAGE=1` and `make coverage` |

`doc/verification.rst` gives every figure with its conditions, and its
known-issues list says what is missing or failing.
