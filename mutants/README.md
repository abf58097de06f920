# Mutant table

Every row of `table.csv` is a deliberate test bug: a one-line fault planted in a copy of the RTL, never in `rtl/`
itself, to show that the named test can fail. The lines were drawn with `scripts/draw_mutants.py` (coreutils `shuf`
fed a fixed byte stream, half from lines it classes as control logic, spread over the six units), and each fault comes
from the script's fixed operator list. `scripts/run_mutants.sh` applies each row to a copy under `build/mutants/`,
builds it, runs the row's test, and records the outcome in the result column of its own copy of the table. A row is
removed only when its mutant does not build or its line is gone, and later draws only add rows.
