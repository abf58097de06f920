# Mutant table

Every row of `table.csv` is a deliberate test bug: a one-line fault planted in a copy of the RTL, never in `rtl/`
itself, to show that the named test can fail. The lines were drawn with `scripts/draw_mutants.py` (coreutils `shuf`
fed a fixed byte stream, half from lines it classes as control logic, spread over the six units), and each fault comes
from the script's fixed operator list. `scripts/run_mutants.sh` applies each row to a copy under `build/mutants/`,
builds it, runs the row's test, and records the outcome in the result column of its own copy of the table. A row is
removed only when its mutant does not build or its line is gone, and later draws only add rows.

## Dahlia-PF table

`table.csv` holds 44 rows for Dahlia-PF (21 in control logic, 23 in data), each naming a top-level scenario
(`top:SCENARIO`, run with `dv/run_top.sh 6 24`) or a unit bench (`unit:linker`, `unit:puppi`, `unit:sorter`,
`unit:commit`). `make mutants` runs it with `MUTANT_PROVED=mutants/proved.txt` and the waivers of `waivers.csv`. An ID
is never given to a second fault, so the IDs have gaps. M52 and M59 plant the same faults on the same lines as M06 and
M21, because two draws picked those lines, and all four are killed. The last full run killed 40 rows and left four
survivors:

| Row | Line | Result |
| --- | --- | --- |
| M02 | reset value of `first_q` in `dpf_region_route`, whose counters load zero either way | waived |
| M22 | reset value of `frame_parity_q` in `dpf_link_rx`, never stored above the receiver | waived |
| M56 | default of `trk_em_home` in `dpf_linker_resolve`, overwritten in every clock where it is read | proved equivalent by eqy |
| M57 | latency check in `dpf_puppi_lane`, not generated either way | proved equivalent by eqy at a reduced size |

M56 is proved by `formal/dpf_mutant_M56.eqy` on `dpf_linker_resolve` at its default size. The row sets the home flag
of every track that no EM cluster won, but `trk_em_home` is read only together with `trk_em_won`, and both are written
by the same loop in the same clock, so a set `trk_em_won` always comes with the cluster's own home flag. The two flags
have no reset, so both copies power up with every flop at zero, and the two flag sets are left unmatched so that
each partition that reads them holds both copies of both. The job merges the bits of each signal into one partition
(53 in all) and proves every partition with the `abc pdr` engine. It takes about 56 s of processor time. Planting the
killed row M38 instead makes it fail on the partitions of `decide_next` and `had_select`.

M57 is proved by `formal/dpf_mutant_M57.eqy` on `dpf_puppi_lane` at a reduced size of 2 tracks, 2 hadronic
clusters, 1 EM cluster and 1 muon. The row turns `>` into `>=` in an elaboration-time check of the pipeline length.
The left side is 24 or 26 at every legal `N_TRK` (16 to 32) and 18 at the reduced size, against 34, so neither
version generates the check and both elaborate to the same netlist. With eqy's default partitioning the lane splits
into about 5,500 one-bit partitions even at 4 tracks, so the job merges the bits of each signal as for M56. The delay
lines and the scan counter are left in one-bit partitions, because merged they hold their own stages in gold and
gate and `abc pdr` does not settle them within minutes. The 631 partitions go to SAT, except the distance cuts and
the weight stage, which go to `abc pdr`. The job takes about 175 s of processor time. Planting the killed row M50
instead makes it fail on the partition of `charged_count`.

M02 and M22 are waived in `waivers.csv` with the argument from the RTL. `proved.txt` lists the proved rows with
the job of each, and `make formal` runs both jobs.

## Track finder table

`tf_table.csv` holds 30 rows of the same kind for the track finder and fitter, each naming a top-level scenario
(`tf:SCENARIO`) or one of the two unit benches (`tfunit:front`, `tfunit:fit`). `make mutants` runs it with
`MUTANT_TABLE=mutants/tf_table.csv MUTANT_WAIVERS=mutants/tf_waivers.csv`. The last full run killed 26 rows and
left four survivors, none of which can be seen at the ports of its module, so no new test was written for them.

| Row | Line | Result |
| --- | --- | --- |
| M07 | upper clamp of `min_layers` in `dpf_tf_front` | waived |
| M08 | reset value of `current_valid_q` in `dpf_tf_readout` | proved equivalent by SymbiYosys |
| M28 | latency check in `dpf_tf_fit_lane`, not generated either way | waived |
| M29 | clamp of `n` in `dpf_tf_format` | proved equivalent by eqy |

M08 is proved by `formal/tf_mutant_M08.sby`, which runs in `make formal` in about 13 s. It elaborates the readout
with its default parameters twice, the second time from a copy in which `scripts/apply_mutant.py` plants the row,
so the job fails if the line has moved. A Yosys `miter` drives both copies with the same inputs, `rst` included,
and asserts in every cycle that the outputs agree. Both copies power up with every flop at zero. Output equality
alone is not inductive, because the walk registers can hold a difference for many cycles while `active_q` is low,
so every flop except `current_valid_q` is exposed as an output, and so is `emit` in its place. The smtbmc engine
proves this by k-induction at depth 3. The job fails on M02 and M14, which change reset values that do reach the
ports.

M29 is proved by `formal/tf_mutant_M29.eqy` on `dpf_tf_format`, which `make formal` runs after the SymbiYosys jobs.
`scripts/run_formal.sh` starts it from the repository root with one partition at a time (`eqy -j 1`) and a limit of
1,200 s (`EQY_TIMEOUT`), and the job passes only when eqy reports the designs equivalent. It took 347 s of processor
time that way (517 s on the loaded build machine), against about 200 s of wall-clock time with two jobs. We run it
inside `make formal` rather than from a target of its own because CI already runs the formal step on one core of its
own beside coverage and mutants, so the proof lengthens that step without taking a core from them, while a separate
target would need a core of its own or a place after them. To run it alone:

```
scripts/run_formal.sh build/formal tf_mutant_M29
```

The gate copy is written to `build/mutant_gates/M29`. All 150 partitions go to the `sby` strategy with the
`abc pdr` engine and x-propagation on, because the `sat` strategy did not finish the partition of `krt_prod_q`
behind the 19,132-bit configuration input within several minutes. The partition of `n` holds the `$gt` of gold
and the `$ge` of gate. The same job with M24 planted instead fails on the partition of `z0_sum`.

M07 and M28 are waived in `tf_waivers.csv` with the argument from the RTL. An eqy run on `dpf_tf_front` did not get
through partitioning, because `read_slang` flattens the stub store and Hough array into 181,000 cells.

`tf_proved.txt` lists the proved rows with the job of each proof, and `make mutants` hands it to the report, which
counts a survivor in that list as proved equivalent and names the job.

## Calorimeter trigger table

`calo_table.csv` holds 30 rows for the calorimeter trigger, drawn with `scripts/draw_mutants.py --block calo` over its
six units (towers and window, cluster finders, jets, sums, output and status, configuration), each naming a
top-level scenario (`calo:SCENARIO`, run with `dv/calo/run_calo.sh 32 8 12 199`). `make mutants` runs it with
`MUTANT_TABLE=mutants/calo_table.csv MUTANT_WAIVERS=mutants/calo_waivers.csv MUTANT_PROVED=mutants/calo_proved.txt`.
After the first run M09 was moved from `single_jets` to `dense_jets` and M22 from `close_showers` to `hoe_fail`,
whose events reach their lines (an HT word that waits behind many jets, and a hadronic cluster whose later eta
neighbour is the larger), and both are killed there. Six rows survive every scenario:

| Row | Line | Result |
| --- | --- | --- |
| M01 | lane state of `dpf_calo_towers` that only matters while the lane index is odd | proved under the event builder's lane sequence |
| M16 | parameter check of `dpf_calo_towers`, not generated either way at the default build | proved equivalent by SymbiYosys |
| M19 | reset value of `column_sat_q` in `dpf_calo_sums`, cleared by slot 0 before it is read | proved under the row-slot stream |
| M24 | reset value of `met_run_q` in `dpf_calo_sums`, hidden from the ports by the jet sorter's timing | waived |
| M26 | reset value of the event parity in `dpf_calo_towers` | waived |
| M29 | saturation compare of ET in `dpf_calo_sums`, equal value at the boundary | proved equivalent by eqy |

M01 and M19 are proved with the unit behind a model of the protocol of its inputs, written in
`formal/calo_towers_env.sv` and `formal/calo_sums_env.sv`: the lane sequence of the event builder (a first with
index 0, one index per cycle to 63 with last, index 0 while idle) and the row-slot stream of the towers unit (slots
0 to 32 one every two cycles, slot 0 first after a reset). The bound checkers assert both protocols in simulation.
Planting the killed row M13 in the M01 job makes it fail with a counterexample, and the killed row M10 leaves the M19
job undecided, which `make formal` counts as a failure. M10 and M19 planted in the eqy job of M29 fail it.
