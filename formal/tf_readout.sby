[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
# Lane 0, walking down from column HALF - 1 of an 8-column array
read_slang -DFORMAL dpf_base_pkg.sv dpf_tf_tables_pkg.sv dpf_tf_pkg.sv dpf_tf_cand_if.sv dpf_tf_hough_count.sv dpf_tf_readout.sv tf_readout_formal.sv --top tf_readout_formal
prep -top tf_readout_formal

[files]
../rtl/dpf_base_pkg.sv
../rtl/dpf_tf_tables_pkg.sv
../rtl/dpf_tf_pkg.sv
../rtl/dpf_tf_cand_if.sv
../rtl/dpf_tf_hough_count.sv
../rtl/dpf_tf_readout.sv
tf_readout_formal.sv
