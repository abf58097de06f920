[options]
mode bmc
depth 5

[engines]
smtbmc yices

[script]
read_slang -DFORMAL dpf_tables_pkg.sv dpf_pkg.sv dpf_sort_merge.sv dpf_sort_merge_formal.sv --top dpf_sort_merge_formal
prep -top dpf_sort_merge_formal

[files]
../rtl/dpf_tables_pkg.sv
../rtl/dpf_pkg.sv
../rtl/dpf_sort_merge.sv
dpf_sort_merge_formal.sv
