[options]
mode prove
depth 3

[engines]
smtbmc

[script]
# Gold readout
read_slang --no-implicit-memories --allow-toplevel-iface-ports --top dpf_tf_readout dpf_base_pkg.sv dpf_tf_tables_pkg.sv dpf_tf_pkg.sv dpf_tf_cand_if.sv dpf_tf_hough_count.sv dpf_tf_readout.sv
hierarchy -top dpf_tf_readout
proc
flatten
rename dpf_tf_readout gold
hierarchy -top gold

# Gate readout, with row M08 planted by the mutant runner's own helper
! mkdir -p gate/rtl && cp dpf_tf_readout.sv gate/rtl/
! python3 apply_mutant.py apply tf_table.csv M08 gate
read_slang --no-implicit-memories --allow-toplevel-iface-ports --top dpf_tf_readout dpf_base_pkg.sv dpf_tf_tables_pkg.sv dpf_tf_pkg.sv dpf_tf_cand_if.sv dpf_tf_hough_count.sv gate/rtl/dpf_tf_readout.sv
proc
rename dpf_tf_readout gate

# Compare every flop but current_valid_q, and emit in its place, so the property is inductive
expose -dff */w:* */w:current_valid_q %d
expose */w:emit

# Both copies power up in the same state, so only the reset value differs
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
setundef -zero -init
prep -top miter

[files]
../rtl/dpf_base_pkg.sv
../rtl/dpf_tf_tables_pkg.sv
../rtl/dpf_tf_pkg.sv
../rtl/dpf_tf_cand_if.sv
../rtl/dpf_tf_hough_count.sv
../rtl/dpf_tf_readout.sv
../scripts/apply_mutant.py
../mutants/tf_table.csv
