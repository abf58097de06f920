# Dahlia-PF

Dahlia-PF is a fixed-latency particle-flow and pile-up correlator for one eta-phi sector of a Level-1 trigger ASIC.
It takes tracks, hadronic clusters, EM clusters and muons on five 64-bit links, one event every 66 cycles of a
440 MHz clock with no backpressure, and sends the 64 highest-pT pile-up-weighted candidates of each event, sorted,
with two trailer words. The last output word of every event leaves a fixed number of cycles after the event's input
deadline, also across configuration commits. The RTL is hand-written SystemVerilog for ASAP7.

This is release 1.0. Every feature below is built and tested at the top level, the synthesized netlist of the
default build passes the gate-level checks, and the known issues at the end hold no data corruption or hang.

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
| `make synth` | ASAP7 synthesis of the full default build, or of one unit with `UNIT=name` (names in `syn/config.mk`), and slow-corner timing at 440 MHz (outside CI) |
| `make pnr` | ASAP7 layout of the units named in `PNR_UNITS` with the OpenROAD flow, and its report (outside CI) |
| `make gl GL_NETLIST=...` | gate-level top-level test and reset from X of a synthesized netlist (outside CI) |

## Measured results

Figures were measured on the default build (six regions, 24 tracks, ORBIT_BX of 72 in the testbench) unless the row
says otherwise.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| event rate at full occupancy | one event per 66 cycles | 57 events of 64 objects on all five links, frames exactly 66 cycles apart | `make test` (`full_occupancy`) |
| latency from the deadline to the last output word | identical for every event | 245 cycles on every event of every scenario at six regions (234 at five and nine regions, 223 at four, seven and eight) | `make test` |
| latency from the last input word to the last output word | at most 360 cycles | at most 323 cycles over all top-level tests | `make test` |
| events mixing two configurations | zero across 200 random commits | zero: all 3,352 frames of `commits` matched the model of the epoch in their trailer | `make test` (`commits`) |
| neutral weights within 1/64 of the NumPy float model | 99% | 99.88% of 22,479 neutrals (99.72% of the 9,978 with charged neighbours in the cone), worst error 0.0275 | `make weight` |
| object balance | exact on every event | exact on every frame of every scenario, and checked by object identity in the model | `make test` |
| boundary particles | output as inside one region | five particle kinds across every phi boundary, the phi wrap and an eta boundary, both ways round, on 8 builds | `make test` (`boundary_scan`) |
| top-level tests | all pass | 72 of 72 over 8 builds (4 to 9 regions, 16 to 32 tracks), and 8 of 8 unit testbench runs | `make test` |
| lint | clean | Verilator `-Wall` and slang clean on 8 builds | `make lint` |
| line and branch coverage | 90% | 99.5% (lines 428 of 428, branches 477 of 482), 20 of 20 cover points hit, including halo clusters and muons, home-first eviction and the boundary count | `make coverage` |
| formal proofs | every job proved | 5 of 5 jobs pass: deskew FIFO and region sorter (abc pdr), commit engine with its commit bound and bank-write property (k-induction depth 3), sector merge network (k-induction depth 4, reduced package of 8 list and 3 incoming entries) and its cover run | `make formal` |
| planted test bugs | every mutant killed or proved equivalent | 28 killed, 2 survived and waived (M02, M22), none listed, none proved, of 30 | `make mutants` |
| CI run time | 10 min for lint, test and elab, 30 min in all | lint, test and elab 10.7 min (643 s, of which `make test` 606 s), all checks 20.9 min (1,252 s), on a clean clone with an empty HOME on the 8-core machine with two low-priority Yosys runs beside it (other jobs joined during coverage and mutants); the 10-minute aim is missed by 43 s | `.ci/run` |
| synthesis at 440 MHz | no negative slack at the slow corner | full default build 1,499,733 cells, 182,252 flops, 195,494 um^2, worst setup slack 46.6 ps at WC before placement (APB read path from `paddr` to `prdata`, through both port budgets), no failing endpoint; units alone: APB register file 38,033 cells, commit engine 76,589, sector merge 112,161, linker lane 214,883, ranking 258,264 and pile-up lane 322,827, all met | `make synth`, `make synth UNIT=...` |
| gate-level checks | netlist passes one top-level test, and leaves reset with every control output known from X | on the `make synth` netlist of the final RTL: `full_occupancy` passes with every cell replaced by its Liberty function (57 frames matched the model, 66 cycles apart, latency 245 cycles from the deadline on every event, `irq` right in 4,164 cycles), in 1,810 s; reset from X in Icarus with the platform's cell models: every control output (`out_valid`, `out_first`, `out_last`, `pready`, `pslverr`, `irq`) known in each of 400 cycles after an 8-cycle reset, in 669 s | `make gl` |
| layout | every net routed, no DRC, no negative slack at WC and BC | CRC (451 cells), deskew FIFO (6,299) and region sorter (13,873) pass at WC and BC, worst setup slack 22.6 ps at WC and worst hold 21.2 ps at WC, no DRC, no unrouted net; larger units not laid out (see known issues) | `make pnr` |

The coverage figure comes from Verilator's line and block points over `rtl/dpf.f`, with the exclusions listed with
their reasons in `dv/coverage/exclusions.txt`.

## Known issues

Failing tests and proofs that stay in the suite are listed in `dv/known_issues.txt`, and the runners report them
without failing. The rest of the list is here.

- The full-design timing in the results table is from before placement, with ideal clocks and unbuffered resets
  (`make synth`, 118 minutes with the module hierarchy kept). Its hold report at BC shows flop-driven outputs such
  as `out_data` 23 ps short of the 68 ps that `syn/constraint.sdc` asks an output to hold after the edge. The
  laid-out units, whose outputs have the same budget, pass hold at BC after the flow's hold repair, but the full
  design is not laid out.
  The first full-design run missed by 1,019.3 ps on 829 endpoints, in the pile-up term units and in the sorter's
  64-term list sums, and both were restructured before this run.
- The unit figures in the results table come from the flow's synthesis of each unit with the configuration,
  constraints and timing commands that `make synth UNIT=...` runs.
- `make pnr` lays out the units under about 30,000 cells, one at a time from `syn/config.mk` and
  `syn/constraint.sdc`, by default the CRC (451 cells), the deskew FIFO (6,299 cells) and the region sorter (13,873
  cells). All three met every criterion at WC and BC (region sorter worst setup slack 22.6 ps at WC, on a path from
  its insert ports to lost_home with no flop in between; no DRC, no unrouted net). The other units are not laid out,
  because the region sorter alone took 80 minutes and 4.8 GB to lay out on this machine and `make synth UNIT=...`
  puts the others well above it (APB register file 38,033 cells, commit engine 76,589, merge 112,161, linker lane
  214,883, ranking 258,264, pile-up lane 322,827).
- `make gl` builds every unit of the netlist as a Verilator protected library, because the whole netlist does not
  fit in memory. Whether those libraries take the testbench's random initial values (`+verilator+rand+reset`) or
  start from zero was not checked.
- `make lint test elab` takes 10.7 minutes on a clean clone on an otherwise idle 8-core machine, against an aim of
  10 (the whole `.ci/run` takes 20.9 minutes, against 30). The test stage is bound by its 16 Verilator builds (8 top-level
  builds and 8 unit benches, 2 to 4.5 minutes each) on 7 job slots. This was the second measurement; the first, on
  a loaded machine, took 29.8 minutes. The last run, on the final RTL with 6 jobs and the gate-level build beside
  it, took 859 s for lint, test and elab and 1,515 s in all.
- A boundary particle is output exactly once only under the conditions of the interface specification ("Boundary
  particles"). Outside them, for example when one of its objects is truncated in one region or another object lies
  in the linking cone, its energy can appear twice or not at all. This is how the specification defines linking in
  overlapping regions, and the tests compare such events with the model word for word. The object balance stays
  exact in every case.
- `make elab` does not flag an undriven variable, because slang gives it its initial value. Verilator `-Wall` in
  `make lint` reports it.
- The specification does not give the cycle in which an IRQ_STATUS bit is set relative to the last output word or
  the orbit boundary, so the top-level tests leave IRQ_STATUS reads and the `irq` level unchecked within three
  cycles of a set.
