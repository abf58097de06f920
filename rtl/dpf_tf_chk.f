// Track finder bound checker modules
rtl/chk/dpf_apb_regs_chk.sv
rtl/chk/dpf_event_builder_chk.sv
rtl/chk/dpf_link_rx_chk.sv
rtl/chk/dpf_timing_chk.sv
rtl/chk/dpf_tf_config_chk.sv
rtl/chk/dpf_tf_fit_chk.sv
rtl/chk/dpf_tf_hough_chk.sv
rtl/chk/dpf_tf_output_chk.sv
rtl/chk/dpf_tf_readout_chk.sv
rtl/chk/dpf_tf_status_chk.sv
rtl/chk/dpf_tf_stub_store_chk.sv
