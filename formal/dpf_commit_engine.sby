[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL dpf_tables_pkg.sv dpf_pkg.sv dpf_crc32.sv dpf_commit_engine.sv dpf_commit_engine_formal.sv --top dpf_commit_engine_formal
prep -top dpf_commit_engine_formal
flatten
# The CRC result is cut free because the properties hold for either outcome and the CRC datapath stalls PDR
cutpoint w:dut.crc_next
opt_clean

[files]
../rtl/dpf_tables_pkg.sv
../rtl/dpf_pkg.sv
../rtl/dpf_crc32.sv
../rtl/dpf_commit_engine.sv
dpf_commit_engine_formal.sv
