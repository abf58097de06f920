// Dahlia-PF sector correlator
module dpf_top
  import dpf_pkg::*;
#(
    parameter int unsigned N_REGIONS = 6,
    parameter int unsigned N_TRK = 24,
    parameter int unsigned N_HAD = 16,
    parameter int unsigned N_EM = 12,
    parameter int unsigned N_MU = 4,
    parameter int unsigned ORBIT_BX = 3564
) (
    input logic clk,
    input logic rst_core,
    input logic rst_apb,

    input logic bx_marker,
    input logic orbit_marker,

    input logic [N_LINKS-1:0] link_valid,
    input logic [N_LINKS-1:0] link_eoe,
    input logic [N_LINKS-1:0][63:0] link_data,

    output logic out_valid,
    output logic out_first,
    output logic out_last,
    output logic [63:0] out_data,

    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic [2:0] pprot,
    output logic [31:0] prdata,
    output logic pready,
    output logic pslverr,

    output logic irq
);

  localparam int unsigned LANES = dpf_lanes(N_REGIONS);
  localparam int unsigned N_CAND = N_TRK + N_HAD + N_EM + N_MU;

  dpf_timing_if tim_bus ();
  dpf_cfg_if cfg_bus ();
  dpf_stat_if stat_bus ();
  dpf_lane_if #(.LINKS(N_LINKS)) lane_bus ();
  dpf_vertex_if vertex_bus ();
  dpf_region_if #(
      .LANES(LANES),
      .N_TRK(N_TRK),
      .N_HAD(N_HAD),
      .N_EM (N_EM),
      .N_MU (N_MU)
  ) region_bus ();
  dpf_cand_if #(
      .LANES (LANES),
      .N_CAND(N_CAND)
  ) link_bus ();
  dpf_cand_if #(
      .LANES (LANES),
      .N_CAND(N_CAND)
  ) puppi_bus ();
  dpf_sorted_if sorted_bus ();

  dpf_timing #(
      .ORBIT_BX(ORBIT_BX)
  ) u_timing (
      .clk(clk),
      .rst(rst_core),
      .bx_marker(bx_marker),
      .orbit_marker(orbit_marker),
      .active_bank(cfg_bus.active_bank),
      .epoch(cfg_bus.epoch),
      .tim(tim_bus)
  );

  dpf_event_builder #(
      .LINKS(N_LINKS),
      .LINK_TYPES(LINK_TYPES),
      .VOTE(ID_VOTE)
  ) u_event_builder (
      .clk(clk),
      .rst(rst_core),
      .link_valid(link_valid),
      .link_eoe(link_eoe),
      .link_data(link_data),
      .tim(tim_bus),
      .lanes(lane_bus),
      .id_learned(stat_bus.id_learned)
  );

  dpf_regionizer #(
      .N_REGIONS(N_REGIONS),
      .N_TRK(N_TRK),
      .N_HAD(N_HAD),
      .N_EM(N_EM),
      .N_MU(N_MU)
  ) u_regionizer (
      .clk(clk),
      .rst(rst_core),
      .lanes(lane_bus),
      .cfg(cfg_bus),
      .regions(region_bus)
  );

  dpf_vertex u_vertex (
      .clk(clk),
      .rst(rst_core),
      .lanes(lane_bus),
      .cfg(cfg_bus),
      .vertex(vertex_bus)
  );

  dpf_linker #(
      .N_REGIONS(N_REGIONS),
      .N_TRK(N_TRK),
      .N_HAD(N_HAD),
      .N_EM(N_EM),
      .N_MU(N_MU)
  ) u_linker (
      .clk(clk),
      .rst(rst_core),
      .cfg(cfg_bus),
      .regions(region_bus),
      .cands(link_bus)
  );

  dpf_puppi #(
      .N_REGIONS(N_REGIONS),
      .N_TRK(N_TRK),
      .N_HAD(N_HAD),
      .N_EM(N_EM),
      .N_MU(N_MU)
  ) u_puppi (
      .clk(clk),
      .rst(rst_core),
      .cfg(cfg_bus),
      .vertex(vertex_bus),
      .cands_in(link_bus),
      .cands_out(puppi_bus)
  );

  dpf_sorter #(
      .N_REGIONS(N_REGIONS),
      .N_TRK(N_TRK),
      .N_HAD(N_HAD),
      .N_EM(N_EM),
      .N_MU(N_MU)
  ) u_sorter (
      .clk(clk),
      .rst(rst_core),
      .cands(puppi_bus),
      .sorted(sorted_bus)
  );

  dpf_output u_output (
      .clk(clk),
      .rst(rst_core),
      .sorted(sorted_bus),
      .out_valid(out_valid),
      .out_first(out_first),
      .out_last(out_last),
      .out_data(out_data),
      .stat(stat_bus)
  );

  dpf_config #(
      .N_REGIONS(N_REGIONS),
      .N_TRK(N_TRK),
      .N_HAD(N_HAD),
      .N_EM(N_EM),
      .N_MU(N_MU),
      .ORBIT_BX(ORBIT_BX)
  ) u_config (
      .clk(clk),
      .rst_core(rst_core),
      .rst_apb(rst_apb),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .tim(tim_bus),
      .stat(stat_bus),
      .cfg(cfg_bus)
  );

endmodule
