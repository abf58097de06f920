[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -DFORMAL dpf_base_pkg.sv dpf_tf_tables_pkg.sv dpf_tf_pkg.sv dpf_tf_track_if.sv dpf_ram_1r1w.sv dpf_tf_output.sv tf_output_formal.sv --top tf_output_formal
prep -top tf_output_formal

[files]
../rtl/dpf_base_pkg.sv
../rtl/dpf_tf_tables_pkg.sv
../rtl/dpf_tf_pkg.sv
../rtl/dpf_tf_track_if.sv
../rtl/dpf_ram_1r1w.sv
../rtl/dpf_tf_output.sv
tf_output_formal.sv
