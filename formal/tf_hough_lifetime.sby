[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -DFORMAL dpf_base_pkg.sv dpf_tf_tables_pkg.sv dpf_tf_pkg.sv dpf_lane_if.sv dpf_tf_cfg_if.sv dpf_tf_cand_if.sv dpf_tf_fetch_if.sv dpf_tf_front_if.sv dpf_tf_stub_store.sv dpf_tf_hough_stub.sv dpf_tf_hough_column.sv dpf_tf_hough_count.sv dpf_tf_readout.sv dpf_tf_front.sv tf_hough_lifetime_formal.sv --top tf_hough_lifetime_formal
prep -top tf_hough_lifetime_formal
flatten
# The stub arithmetic is cut, so a stub's fill bits in every column are free in the cycles where its valid
# reaches them. Edge rows are a small memory, mapped first so that they can be cut.
memory_map
cutpoint w:*u_stub.edge_row_3* w:*u_stub.window_3
opt_clean

[files]
../rtl/dpf_base_pkg.sv
../rtl/dpf_tf_tables_pkg.sv
../rtl/dpf_tf_pkg.sv
../rtl/dpf_lane_if.sv
../rtl/dpf_tf_cfg_if.sv
../rtl/dpf_tf_cand_if.sv
../rtl/dpf_tf_fetch_if.sv
../rtl/dpf_tf_front_if.sv
../rtl/dpf_tf_stub_store.sv
../rtl/dpf_tf_hough_stub.sv
../rtl/dpf_tf_hough_column.sv
../rtl/dpf_tf_hough_count.sv
../rtl/dpf_tf_readout.sv
../rtl/dpf_tf_front.sv
tf_hough_lifetime_formal.sv
