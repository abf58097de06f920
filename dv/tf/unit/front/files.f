rtl/dpf_base_pkg.sv
rtl/dpf_tf_tables_pkg.sv
rtl/dpf_tf_pkg.sv
rtl/dpf_lane_if.sv
rtl/dpf_tf_cfg_if.sv
rtl/dpf_tf_cand_if.sv
rtl/dpf_tf_fetch_if.sv
rtl/dpf_tf_front_if.sv
rtl/dpf_tf_hough_count.sv
rtl/dpf_tf_hough_stub.sv
rtl/dpf_tf_hough_column.sv
rtl/dpf_tf_readout.sv
rtl/dpf_tf_stub_store.sv
rtl/dpf_tf_front.sv
rtl/chk/dpf_tf_hough_chk.sv
rtl/chk/dpf_tf_readout_chk.sv
rtl/chk/dpf_tf_stub_store_chk.sv
dv/tf/unit/front/tb_front.sv
