# Run from the repository root: eqy -f -j 1 -d build/formal/calo_mutant_M29 formal/calo_mutant_M29.eqy

[gold]
read_slang --no-implicit-memories --allow-toplevel-iface-ports --top dpf_calo_sums rtl/dpf_base_pkg.sv rtl/dpf_calo_tables_pkg.sv rtl/dpf_calo_pkg.sv rtl/dpf_calo_cfg_if.sv rtl/dpf_calo_sums.sv
hierarchy -top dpf_calo_sums
proc

[gate]
! rm -rf build/mutant_gates/calo_M29 && mkdir -p build/mutant_gates/calo_M29/rtl && cp rtl/dpf_calo_sums.sv build/mutant_gates/calo_M29/rtl/
! python3 scripts/apply_mutant.py apply mutants/calo_table.csv M29 build/mutant_gates/calo_M29
read_slang --no-implicit-memories --allow-toplevel-iface-ports --top dpf_calo_sums rtl/dpf_base_pkg.sv rtl/dpf_calo_tables_pkg.sv rtl/dpf_calo_pkg.sv rtl/dpf_calo_cfg_if.sv build/mutant_gates/calo_M29/rtl/dpf_calo_sums.sv
hierarchy -top dpf_calo_sums
proc

# Every partition goes to ABC, whose structural hashing merges the identical cones of gold and gate
[strategy abc]
use sby
engine abc pdr
