[options]
mode prove
depth 6

[engines]
smtbmc boolector

[script]
# Gold towers unit behind the event builder's lane sequence
read_slang --no-implicit-memories --top calo_towers_harness dpf_base_pkg.sv dpf_calo_tables_pkg.sv dpf_calo_pkg.sv dpf_lane_if.sv dpf_calo_cfg_if.sv dpf_calo_row_if.sv dpf_calo_towers.sv calo_towers_env.sv
hierarchy -top calo_towers_harness
proc
flatten
rename calo_towers_harness gold
hierarchy -top gold

# Gate, with row M01 planted by the mutant runner's own helper
! mkdir -p gate/rtl && cp dpf_calo_towers.sv gate/rtl/
! python3 apply_mutant.py apply calo_table.csv M01 gate
read_slang --no-implicit-memories --top calo_towers_harness dpf_base_pkg.sv dpf_calo_tables_pkg.sv dpf_calo_pkg.sv dpf_lane_if.sv dpf_calo_cfg_if.sv dpf_calo_row_if.sv gate/rtl/dpf_calo_towers.sv calo_towers_env.sv
proc
rename calo_towers_harness gate

# Every flop is compared but the ones an idle word can reach, so the property is inductive
expose -dff */w:* */w:u_towers.lane_active_q */w:u_towers.in_valid_q %u */w:u_towers.count_valid_q %u */w:u_towers.half_q %u */w:u_towers.masked_sum_q %u */w:u_towers.saturated_sum_q %u %d

# Both copies power up in the same state and share every input, rst included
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
calo_towers_env.sv
../scripts/apply_mutant.py
../mutants/calo_table.csv
