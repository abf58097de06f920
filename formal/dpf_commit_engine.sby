[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -DFORMAL dpf_base_pkg.sv dpf_crc32.sv dpf_commit_engine.sv dpf_commit_engine_formal.sv --top dpf_commit_engine_formal
prep -top dpf_commit_engine_formal
flatten
# The CRC result is cut free because the properties hold for either outcome
cutpoint w:dut.crc_next
opt_clean

[files]
../rtl/dpf_base_pkg.sv
../rtl/dpf_crc32.sv
../rtl/dpf_commit_engine.sv
dpf_commit_engine_formal.sv
