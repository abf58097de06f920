// Track finder RTL, packages and interfaces first
rtl/dpf_base_pkg.sv
rtl/dpf_tf_tables_pkg.sv
rtl/dpf_tf_pkg.sv
rtl/dpf_lane_if.sv
rtl/dpf_timing_if.sv
rtl/dpf_tf_cand_if.sv
rtl/dpf_tf_cfg_if.sv
rtl/dpf_tf_fetch_if.sv
rtl/dpf_tf_front_if.sv
rtl/dpf_tf_track_if.sv
rtl/dpf_apb_regs.sv
rtl/dpf_commit_engine.sv
rtl/dpf_crc32.sv
rtl/dpf_deskew_fifo.sv
rtl/dpf_event_builder.sv
rtl/dpf_link_rx.sv
rtl/dpf_ram_1r1w.sv
rtl/dpf_timing.sv
rtl/dpf_tf_config.sv
rtl/dpf_tf_fit_chi2.sv
rtl/dpf_tf_fit_lane.sv
rtl/dpf_tf_fit_residual.sv
rtl/dpf_tf_fit_weights.sv
rtl/dpf_tf_fit_sums.sv
rtl/dpf_tf_fit_solve.sv
rtl/dpf_tf_format.sv
rtl/dpf_tf_front.sv
rtl/dpf_tf_hough_column.sv
rtl/dpf_tf_hough_count.sv
rtl/dpf_tf_hough_stub.sv
rtl/dpf_tf_output.sv
rtl/dpf_tf_readout.sv
rtl/dpf_tf_status.sv
rtl/dpf_tf_stub_store.sv
rtl/dpf_tf_top.sv
