// Dahlia-PF RTL, packages and interfaces first
rtl/dpf_base_pkg.sv
rtl/dpf_tables_pkg.sv
rtl/dpf_pkg.sv
rtl/dpf_cand_if.sv
rtl/dpf_cfg_if.sv
rtl/dpf_lane_if.sv
rtl/dpf_region_if.sv
rtl/dpf_sorted_if.sv
rtl/dpf_stat_if.sv
rtl/dpf_timing_if.sv
rtl/dpf_vertex_if.sv
rtl/dpf_apb_regs.sv
rtl/dpf_commit_engine.sv
rtl/dpf_config.sv
rtl/dpf_crc32.sv
rtl/dpf_deskew_fifo.sv
rtl/dpf_event_builder.sv
rtl/dpf_link_rx.sv
rtl/dpf_linker.sv
rtl/dpf_linker_dist.sv
rtl/dpf_linker_lane.sv
rtl/dpf_linker_resolve.sv
rtl/dpf_output.sv
rtl/dpf_puppi.sv
rtl/dpf_puppi_lane.sv
rtl/dpf_puppi_sum.sv
rtl/dpf_puppi_term.sv
rtl/dpf_puppi_weight.sv
rtl/dpf_region_route.sv
rtl/dpf_region_sorter.sv
rtl/dpf_regionizer.sv
rtl/dpf_sort_merge.sv
rtl/dpf_sort_rank.sv
rtl/dpf_sorter.sv
rtl/dpf_timing.sv
rtl/dpf_top.sv
rtl/dpf_vertex.sv
