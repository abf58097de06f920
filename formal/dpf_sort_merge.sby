[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -DFORMAL dpf_pkg_merge.sv dpf_sort_merge.sv dpf_sort_merge_formal.sv --top dpf_sort_merge_formal
prep -top dpf_sort_merge_formal

[files]
dpf_pkg_merge.sv
../rtl/dpf_sort_merge.sv
dpf_sort_merge_formal.sv
