// Calorimeter trigger RTL, packages and interfaces first
rtl/dpf_base_pkg.sv
rtl/dpf_calo_tables_pkg.sv
rtl/dpf_calo_pkg.sv
rtl/dpf_lane_if.sv
rtl/dpf_timing_if.sv
rtl/dpf_calo_cfg_if.sv
rtl/dpf_calo_row_if.sv
rtl/dpf_calo_window_if.sv
rtl/dpf_calo_cluster_if.sv
rtl/dpf_calo_jets_if.sv
rtl/dpf_apb_regs.sv
rtl/dpf_commit_engine.sv
rtl/dpf_crc32.sv
rtl/dpf_deskew_fifo.sv
rtl/dpf_event_builder.sv
rtl/dpf_link_rx.sv
rtl/dpf_ram_1r1w.sv
rtl/dpf_timing.sv
rtl/dpf_calo_towers.sv
rtl/dpf_calo_window.sv
rtl/dpf_calo_clusters.sv
rtl/dpf_calo_em_finder.sv
rtl/dpf_calo_had_finder.sv
rtl/dpf_calo_cluster_queue.sv
rtl/dpf_calo_jets.sv
rtl/dpf_calo_jet_finder.sv
rtl/dpf_calo_jet_sorter.sv
rtl/dpf_calo_sums.sv
rtl/dpf_calo_out_lane.sv
rtl/dpf_calo_status.sv
rtl/dpf_calo_config.sv
rtl/dpf_calo_top.sv
