# Run from the repository root: eqy -f -j 2 -d build/formal/tf_mutant_M29 formal/tf_mutant_M29.eqy

[gold]
read_slang --no-implicit-memories --top dpf_tf_format rtl/dpf_base_pkg.sv rtl/dpf_tf_tables_pkg.sv rtl/dpf_tf_pkg.sv rtl/dpf_tf_format.sv
hierarchy -top dpf_tf_format
proc

[gate]
! rm -rf build/mutant_gates/M29 && mkdir -p build/mutant_gates/M29/rtl && cp rtl/dpf_tf_format.sv build/mutant_gates/M29/rtl/
! python3 scripts/apply_mutant.py apply mutants/tf_table.csv M29 build/mutant_gates/M29
read_slang --no-implicit-memories --top dpf_tf_format rtl/dpf_base_pkg.sv rtl/dpf_tf_tables_pkg.sv rtl/dpf_tf_pkg.sv build/mutant_gates/M29/rtl/dpf_tf_format.sv
hierarchy -top dpf_tf_format
proc

# The sat strategy stalls on the wide configuration multiplexer in front of the krt multiplier, while ABC's
# structural hashing merges the identical cones of gold and gate, so every partition goes to ABC.
[strategy abc]
use sby
engine abc pdr
