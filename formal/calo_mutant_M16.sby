[options]
mode prove
depth 2

[engines]
smtbmc

[script]
# Gold towers unit at the default build
read_slang --no-implicit-memories --allow-toplevel-iface-ports --top dpf_calo_towers dpf_base_pkg.sv dpf_calo_tables_pkg.sv dpf_calo_pkg.sv dpf_lane_if.sv dpf_calo_cfg_if.sv dpf_calo_row_if.sv dpf_calo_towers.sv
hierarchy -top dpf_calo_towers
proc
flatten
rename dpf_calo_towers gold
hierarchy -top gold

# Gate towers unit, with row M16 planted by the mutant runner's own helper
! mkdir -p gate/rtl && cp dpf_calo_towers.sv gate/rtl/
! python3 apply_mutant.py apply calo_table.csv M16 gate
read_slang --no-implicit-memories --allow-toplevel-iface-ports --top dpf_calo_towers dpf_base_pkg.sv dpf_calo_tables_pkg.sv dpf_calo_pkg.sv dpf_lane_if.sv dpf_calo_cfg_if.sv dpf_calo_row_if.sv gate/rtl/dpf_calo_towers.sv
proc
rename dpf_calo_towers gate

# Every flop is compared, so equal logic is inductive at once
expose -dff */w:*
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
setundef -zero -init
prep -top miter

[files]
../rtl/dpf_base_pkg.sv
../rtl/dpf_calo_tables_pkg.sv
../rtl/dpf_calo_pkg.sv
../rtl/dpf_lane_if.sv
../rtl/dpf_calo_cfg_if.sv
../rtl/dpf_calo_row_if.sv
../rtl/dpf_calo_towers.sv
../scripts/apply_mutant.py
../mutants/calo_table.csv
