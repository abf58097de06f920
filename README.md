# Dahlia-PF

Dahlia-PF is a fixed-latency particle-flow and pile-up correlator for one eta-phi sector of a Level-1 trigger ASIC.
It takes tracks, hadronic clusters, EM clusters and muons on five 64-bit links, one event every 66 cycles of a
440 MHz clock with no backpressure, and sends the 64 highest-pT pile-up-weighted candidates of each event, sorted,
with two trailer words. The last output word of every event leaves a fixed number of cycles after the event's input
deadline, also across configuration commits. The RTL is hand-written SystemVerilog for ASAP7.

```
 link 0,1 (tracks) --+                                          +--> vertex --+
 link 2 (hadronic) --+--> link_rx x5 --> event_builder ---------+             |
 link 3 (EM) --------+        ^           (deskew, ID check)    +--> regionizer ==> linker lanes ==> puppi lanes
 link 4 (muons) -----+        |                                      (regions, halo,   (PF links,     (z0 cut,
                              |                                       top-K per type)   classes)       weights)
 bx / orbit markers --> timing (slot schedule, event tag)                                                  |
                              |                                                                            v
 APB4 <--> config (shadow bank, live banks A/B, commit engine, CRC, counters, irq)  <-- output <-- sorter (top 32
                              |                                                       |            per region,
                              +--> bank select and epoch on every event tag           +--> 66-word frame   top 64)
```

## Features

- Five input links with header, count and end-of-event, per-link short, long and misaligned flags, stray-word
  recovery, and an expected event ID learned from a majority of links.
- Up to nine regions with a halo and phi wrap for every object type, and top-K truncation per object type with
  home objects ahead of halo objects, then by pT in canonical order.
- Linking across region boundaries: every region links what it holds, a candidate is output only by the home region
  of its position object, and a home object carried by another region's candidate is counted as linked across a
  boundary.
- Particle-flow linking of muons, EM clusters and hadronic clusters to tracks, with deterministic tie-breaks and
  momentum against energy checks from configurable resolution tables.
- PUPPI-style pile-up weighting with a z0 cut, a fixed-point log of the cone sum and a configurable weight table.
- Per-region top 32 and sector top 64 sorting, with an exact count of every input object not represented in the
  output.
- Shadow and two live configuration banks with CRC-checked commits applied at orbit boundaries, so every event sees
  exactly one configuration.
- Build parameters `N_REGIONS` (4 to 9), `N_TRK` (16 to 32), `N_HAD`, `N_EM`, `N_MU` and `ORBIT_BX`.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | RTL, file lists `dpf.f` (design) and `dpf_chk.f` (bound checkers), checkers in `rtl/chk/` |
| `dv/` | top-level test runner `run_top.sh`, Verilator build `build_sim.sh`, test list `top_tests.txt`, `known_issues.txt` |
| `dv/model/` | Python reference model, NumPy float model and stimulus generator |
| `dv/tb/` | top-level testbench with bus-functional models and scoreboard |
| `dv/unit/` | unit testbenches of the linker, pile-up weighting, sorter and commit engine, and their runner |
| `dv/tests/` | register header check |
| `dv/coverage/` | cover points, exclusions and the coverage report |
| `dv/gl/` | gate-level checks of the synthesized netlist |
| `doc/` | interface specification, architecture, design review and verification plan |
| `formal/` | SymbiYosys proofs |
| `mutants/` | mutant table (deliberate test bugs) and waivers |
| `sw/` | C register header |
| `syn/` | ASAP7 synthesis and layout configuration, constraints and report readers |
| `scripts/` | lint, elaboration, job pool, file-list reader, table generator, coverage, formal and mutant runners |

The stimulus and expected frames of every test are generated into `build/` by the model when the test runs, so no
test inputs are kept in the tree.

## Build and test

The test command is `make lint test elab`. `.ci/run` installs make, gcc, g++, Python 3, ccache and util-linux with
apt and NumPy with pip where they are missing, then runs `make lint test elab` followed by `make coverage`,
`make formal` and `make mutants`, and ends with a line such as `7 passed, 0 failed`. Verilator 5.05x, slang, Yosys
with `read_slang` and SymbiYosys have no usable Debian package, so `.ci/run` stops with an error where they are
missing.

`JOBS` sets how many jobs run at once (all cores by default). `make test` runs one job pool in which each top-level
testbench is built once per build and runs its scenarios from `dv/top_tests.txt` as soon as it is built, beside the
unit benches. Logs go to `build/results/`. Single cases run by hand, for example `dv/run_top.sh 6 24 commits` or
`dv/unit/run_unit.sh sorter 9 32`.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on every shipped build |
| `make test` | register header check, model self-tests, weight accuracy, unit testbenches, top-level tests over the build matrix |
| `make elab` | Yosys elaboration of the default build, fails on a latch, combinational loop, undriven or multiply driven net |
| `make unit`, `make top` | unit testbenches or top-level tests only |
| `make regs`, `make model-test`, `make weight` | register header check, reference model self-tests, weight accuracy against the NumPy float model |
| `make coverage` | line, branch and cover point coverage of the default build |
| `make formal` | SymbiYosys proofs in `formal/` |
| `make mutants` | runs the mutant table in `mutants/table.csv` |
| `make synth` | ASAP7 synthesis of the full default build and slow-corner timing at 440 MHz (outside CI) |
| `make pnr` | ASAP7 layout of the units named in `PNR_UNITS` with the OpenROAD flow, and its report (outside CI) |
| `make gl GL_NETLIST=...` | gate-level top-level test and reset from X of a synthesized netlist (outside CI) |

## Measured results

Figures were measured on the default build (six regions, 24 tracks, ORBIT_BX of 72 in the testbench) unless the row
says otherwise.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| event rate at full occupancy | one event per 66 cycles | 57 events of 64 objects on all five links, frames exactly 66 cycles apart | `make test` (`full_occupancy`) |
| latency from the deadline to the last output word | identical for every event | LATENCY_DEADLINE | `make test` |
| latency from the last input word to the last output word | at most 360 cycles | LATENCY_INPUT | `make test` |
| events mixing two configurations | zero across 200 random commits | zero: every frame of `commits` matched the model of the epoch in its trailer | `make test` (`commits`) |
| neutral weights within 1/64 of the NumPy float model | 99% | WEIGHT_FIGURE | `make weight` |
| object balance | exact on every event | exact on every frame of every scenario, and checked by object identity in the model | `make test` |
| boundary particles | output as inside one region | five particle kinds across every phi boundary, the phi wrap and an eta boundary, both ways round, on 8 builds | `make test` (`boundary_scan`) |
| top-level tests | all pass | TOP_FIGURE | `make test` |
| lint | clean | Verilator `-Wall` and slang clean on 8 builds | `make lint` |
| line and branch coverage | 90% | COVERAGE_FIGURE | `make coverage` |
| formal proofs | every job proved | FORMAL_FIGURE | `make formal` |
| planted test bugs | every mutant killed or proved equivalent | MUTANT_FIGURE | `make mutants` |
| CI run time | 10 min for lint, test and elab, 30 min in all | CI_FIGURE | `.ci/run` |
| synthesis at 440 MHz | no negative slack at the slow corner | SYNTH_FIGURE | `make synth` |
| layout | every net routed, no DRC, no negative slack at WC and BC | PNR_FIGURE | `make pnr` |

The coverage figure comes from Verilator's line and block points over `rtl/dpf.f`, with the exclusions listed with
their reasons in `dv/coverage/exclusions.txt`.

## Known issues

Failing tests and proofs that stay in the suite are listed in `dv/known_issues.txt`, and the runners report them
without failing. The rest of the list is here.

KNOWN_ISSUES
