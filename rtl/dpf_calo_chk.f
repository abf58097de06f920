// Calorimeter trigger bound checker modules
rtl/chk/dpf_apb_regs_chk.sv
rtl/chk/dpf_event_builder_chk.sv
rtl/chk/dpf_link_rx_chk.sv
rtl/chk/dpf_timing_chk.sv
rtl/chk/dpf_calo_towers_chk.sv
rtl/chk/dpf_calo_cluster_chk.sv
rtl/chk/dpf_calo_jet_chk.sv
rtl/chk/dpf_calo_output_chk.sv
rtl/chk/dpf_calo_config_chk.sv
