// Fit lane unit testbench sources
rtl/dpf_base_pkg.sv
rtl/dpf_tf_tables_pkg.sv
rtl/dpf_tf_pkg.sv
rtl/dpf_tf_cfg_if.sv
rtl/dpf_tf_cand_if.sv
rtl/dpf_tf_fetch_if.sv
rtl/dpf_tf_track_if.sv
rtl/dpf_tf_fit_residual.sv
rtl/dpf_tf_fit_weights.sv
rtl/dpf_tf_fit_sums.sv
rtl/dpf_tf_fit_solve.sv
rtl/dpf_tf_fit_chi2.sv
rtl/dpf_tf_format.sv
rtl/dpf_tf_fit_lane.sv
rtl/chk/dpf_tf_fit_chk.sv
dv/tf/unit/fit/tb_fit.sv
