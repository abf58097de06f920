[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL dpf_base_pkg.sv dpf_tables_pkg.sv dpf_pkg.sv dpf_region_sorter.sv dpf_region_sorter_formal.sv --top dpf_region_sorter_formal
prep -top dpf_region_sorter_formal

[files]
../rtl/dpf_base_pkg.sv
../rtl/dpf_tables_pkg.sv
../rtl/dpf_pkg.sv
../rtl/dpf_region_sorter.sv
dpf_region_sorter_formal.sv
