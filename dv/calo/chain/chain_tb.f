dv/tb/dpf_tb_pkg.sv
dv/tb/dpf_tb_clock.sv
dv/tb/dpf_reset_ctl.sv
dv/tb/dpf_timing_bfm.sv
dv/tb/dpf_link_bfm.sv
dv/tb/dpf_apb_bfm.sv
dv/tb/dpf_player.sv
dv/tb/dpf_irq_expect.sv
dv/tb/dpf_out_monitor.sv
dv/tb/dpf_scoreboard.sv
dv/tb/dpf_frame_monitor.sv
dv/tb/dpf_frame_expect.sv
dv/tf/tb/tf_tb_pkg.sv
dv/tf/tb/tf_monitor.sv
dv/tf/tb/tf_scoreboard.sv
dv/calo/tb/calo_tb_pkg.sv
dv/calo/tb/calo_monitor.sv
dv/calo/tb/calo_scoreboard.sv
dv/calo/chain/chain_tb_top.sv
