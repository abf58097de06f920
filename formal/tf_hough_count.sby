[options]
mode prove
depth 7

[engines]
smtbmc boolector

[script]
read_slang -DFORMAL dpf_tf_hough_count.sv tf_hough_count_formal.sv --top tf_hough_count_formal
prep -top tf_hough_count_formal

[files]
../rtl/dpf_tf_hough_count.sv
tf_hough_count_formal.sv
