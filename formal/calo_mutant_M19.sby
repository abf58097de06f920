[options]
mode prove
depth 3

# Boolector substitutes the equalities that the induction assumes, so the multipliers of gold and gate collapse into
# one. Yices stalls on them.
[engines]
smtbmc boolector

[script]
# Gold sums unit behind the finder's row stream
read_slang --no-implicit-memories --top calo_sums_harness dpf_base_pkg.sv dpf_calo_tables_pkg.sv dpf_calo_pkg.sv dpf_calo_cfg_if.sv dpf_calo_sums.sv calo_sums_env.sv
hierarchy -top calo_sums_harness
proc
flatten
rename calo_sums_harness gold
hierarchy -top gold

# Gate, with row M19 planted by the mutant runner's own helper
! mkdir -p gate/rtl && cp dpf_calo_sums.sv gate/rtl/
! python3 apply_mutant.py apply calo_table.csv M19 gate
read_slang --no-implicit-memories --top calo_sums_harness dpf_base_pkg.sv dpf_calo_tables_pkg.sv dpf_calo_pkg.sv dpf_calo_cfg_if.sv gate/rtl/dpf_calo_sums.sv calo_sums_env.sv
proc
rename calo_sums_harness gate

# Every flop but column_sat_q is compared, and the harness compares that one after the slot 0 row
expose -dff */w:* */w:u_sums.column_sat_q %d
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
setundef -zero -init
prep -top miter

[files]
../rtl/dpf_base_pkg.sv
../rtl/dpf_calo_tables_pkg.sv
../rtl/dpf_calo_pkg.sv
../rtl/dpf_calo_cfg_if.sv
../rtl/dpf_calo_sums.sv
calo_sums_env.sv
../scripts/apply_mutant.py
../mutants/calo_table.csv
