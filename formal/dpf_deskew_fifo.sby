[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL dpf_deskew_fifo.sv dpf_deskew_fifo_formal.sv --top dpf_deskew_fifo_formal
prep -top dpf_deskew_fifo_formal

[files]
../rtl/dpf_deskew_fifo.sv
dpf_deskew_fifo_formal.sv
