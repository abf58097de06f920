// Track finder and fitter of one phi sector
module dpf_tf_top
  import dpf_base_pkg::*;
  import dpf_tf_pkg::*;
#(
    parameter int unsigned N_QPT = 16,
    parameter int unsigned N_PHI = 32,
    parameter int unsigned N_STUBS = 64,
    parameter int unsigned ORBIT_BX = 3564
) (
    input logic clk,
    input logic rst_core,
    input logic rst_apb,

    input logic bx_marker,
    input logic orbit_marker,

    input logic [N_LAYERS-1:0] link_valid,
    input logic [N_LAYERS-1:0] link_eoe,
    input logic [N_LAYERS-1:0][63:0] link_data,

    output logic [N_LANES-1:0] out_valid,
    output logic [N_LANES-1:0] out_eoe,
    output logic [N_LANES-1:0][63:0] out_data,

    output logic status_valid,
    output dpf_tf_status_t status,

    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [TF_APB_ADDR_W-1:0] paddr,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic [2:0] pprot,
    output logic [31:0] prdata,
    output logic pready,
    output logic pslverr,

    output logic irq
);

  localparam logic [N_LAYERS-1:0][HDR_TYPE_W-1:0] LINK_TYPES = {
    TYPE_STUB_BASE + 4'd5,
    TYPE_STUB_BASE + 4'd4,
    TYPE_STUB_BASE + 4'd3,
    TYPE_STUB_BASE + 4'd2,
    TYPE_STUB_BASE + 4'd1,
    TYPE_STUB_BASE
  };
  localparam int unsigned ID_VOTE = 4;

  dpf_timing_if tim_bus ();
  dpf_lane_if #(.LINKS(N_LAYERS)) lane_bus ();
  dpf_tf_cfg_if cfg_bus ();
  dpf_tf_front_if front_bus ();
  dpf_tf_cand_if cand0_bus ();
  dpf_tf_cand_if cand1_bus ();
  dpf_tf_fetch_if fetch0_bus ();
  dpf_tf_fetch_if fetch1_bus ();
  dpf_tf_track_if track0_bus ();
  dpf_tf_track_if track1_bus ();

  logic active_bank;
  logic [EPOCH_W-1:0] epoch;
  logic id_learned;
  logic frame_start;
  logic [63:0] frame_header;
  logic event_bank;
  logic [N_LANES-1:0][TRACKS_W-1:0] lane_kept;
  logic [N_LANES-1:0][TRACKS_W-1:0] lane_rejected;
  logic [N_LANES-1:0][TRACKS_W-1:0] lane_duplicates;

  dpf_timing #(
      .ORBIT_BX(ORBIT_BX)
  ) u_timing (
      .clk(clk),
      .rst(rst_core),
      .bx_marker(bx_marker),
      .orbit_marker(orbit_marker),
      .active_bank(active_bank),
      .epoch(epoch),
      .tim(tim_bus)
  );

  dpf_event_builder #(
      .LINKS(N_LAYERS),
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
      .id_learned(id_learned)
  );

  dpf_tf_front #(
      .N_QPT  (N_QPT),
      .N_PHI  (N_PHI),
      .N_STUBS(N_STUBS)
  ) u_front (
      .clk(clk),
      .rst(rst_core),
      .lanes(lane_bus),
      .cfg(cfg_bus),
      .cand0(cand0_bus),
      .cand1(cand1_bus),
      .fetch0(fetch0_bus),
      .fetch1(fetch1_bus),
      .front(front_bus)
  );

  // Lane 0
  dpf_tf_fit_lane #(
      .N_QPT(N_QPT),
      .N_PHI(N_PHI)
  ) u_fit_lane0 (
      .clk  (clk),
      .rst  (rst_core),
      .cand (cand0_bus),
      .fetch(fetch0_bus),
      .cfg  (cfg_bus),
      .track(track0_bus)
  );

  dpf_tf_output u_output0 (
      .clk(clk),
      .rst(rst_core),
      .track(track0_bus),
      .frame_start(frame_start),
      .frame_header(frame_header),
      .kept(lane_kept[0]),
      .rejected(lane_rejected[0]),
      .duplicates(lane_duplicates[0]),
      .out_valid(out_valid[0]),
      .out_eoe(out_eoe[0]),
      .out_data(out_data[0])
  );

  // Lane 1
  dpf_tf_fit_lane #(
      .N_QPT(N_QPT),
      .N_PHI(N_PHI)
  ) u_fit_lane1 (
      .clk  (clk),
      .rst  (rst_core),
      .cand (cand1_bus),
      .fetch(fetch1_bus),
      .cfg  (cfg_bus),
      .track(track1_bus)
  );

  dpf_tf_output u_output1 (
      .clk(clk),
      .rst(rst_core),
      .track(track1_bus),
      .frame_start(frame_start),
      .frame_header(frame_header),
      .kept(lane_kept[1]),
      .rejected(lane_rejected[1]),
      .duplicates(lane_duplicates[1]),
      .out_valid(out_valid[1]),
      .out_eoe(out_eoe[1]),
      .out_data(out_data[1])
  );

  dpf_tf_status u_status (
      .clk(clk),
      .rst(rst_core),
      .lanes(lane_bus),
      .front(front_bus),
      .kept(lane_kept),
      .rejected(lane_rejected),
      .duplicates(lane_duplicates),
      .frame_start(frame_start),
      .frame_header(frame_header),
      .status_valid(status_valid),
      .status(status),
      .event_bank(event_bank)
  );

  dpf_tf_config #(
      .N_QPT(N_QPT),
      .N_PHI(N_PHI),
      .N_STUBS(N_STUBS),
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
      .id_learned(id_learned),
      .status_valid(status_valid),
      .status(status),
      .event_bank(event_bank),
      .active_bank(active_bank),
      .epoch(epoch),
      .cfg(cfg_bus)
  );

endmodule
