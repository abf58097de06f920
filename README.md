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
- Up to nine regions with a halo and phi wrap, and top-K truncation by pT per object type in canonical order.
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
| `dv/model/` | Python reference model, NumPy float model and stimulus generator |
| `dv/tb/` | top-level testbench with bus-functional models and scoreboard |
| `dv/unit/` | unit testbenches of the linker, pile-up weighting, sorter and commit engine |
| `dv/tests/` | register header check, test inputs in `dv/tests/cases/` |
| `doc/` | interface specification, architecture and design review |
| `sw/` | C register header |
| `syn/` | ASAP7 synthesis configuration and constraints |
| `scripts/` | lint, elaboration, test runners, table generator and mutant drawing |

## Build and test

The test command is `make lint test elab`, which is what `.ci/run` runs after installing what it needs. Verilator
5.05x, slang, Yosys with `read_slang`, Python 3 with NumPy and a C compiler must be on the path. slang and the
Yosys slang front end have no Debian package, so `.ci/run` stops with an error where they are missing.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on every shipped build |
| `make test` | register header check, model self-checks, unit testbenches, top-level tests over the build matrix, weight accuracy |
| `make elab` | Yosys elaboration, fails on a latch, combinational loop, undriven or multiply driven net |
| `make weight` | weight accuracy of the fixed-point model against the NumPy float model |
| `make synth` | ASAP7 synthesis and timing with the OpenROAD flow scripts |
| `make mutants` | runs the mutant table in `mutants/table.csv` |

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| event rate | one event per 66 cycles at full occupancy | see below | `make test` (`full_occupancy`) |

## Known issues

The list is kept in `dv/known_issues.txt` for tests and here for everything else.
