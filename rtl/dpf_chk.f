// Bound checker modules
rtl/chk/dpf_apb_regs_chk.sv
rtl/chk/dpf_config_chk.sv
rtl/chk/dpf_event_builder_chk.sv
rtl/chk/dpf_link_rx_chk.sv
rtl/chk/dpf_linker_chk.sv
rtl/chk/dpf_output_chk.sv
rtl/chk/dpf_puppi_chk.sv
rtl/chk/dpf_region_sorter_chk.sv
rtl/chk/dpf_regionizer_chk.sv
rtl/chk/dpf_sorter_chk.sv
rtl/chk/dpf_timing_chk.sv
rtl/chk/dpf_vertex_chk.sv
