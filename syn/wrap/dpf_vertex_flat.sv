// Flat-ported dpf_vertex for layout
module dpf_vertex_flat
  import dpf_pkg::*;
(
    input logic clk,
    input logic rst,

    input logic lanes_first,
    input logic lanes_last,
    input logic [5:0] lanes_index,
    input logic [N_LINKS-1:0] lanes_valid,
    input logic [N_LINKS-1:0][63:0] lanes_word,
    input logic [EVENT_ID_W-1:0] lanes_event_id,
    input logic [BX_W-1:0] lanes_bx,
    input logic lanes_bank,
    input logic [EPOCH_W-1:0] lanes_epoch,
    input logic lanes_id_learned,
    input logic [3*N_LINKS-1:0] lanes_link_flags,
    input logic lanes_timing_err,
    input logic [COUNT_W-1:0] lanes_drops,
    input logic lanes_major_valid,
    input logic [EVENT_ID_W-1:0] lanes_major_id,

    input logic [1:0][PT_W-1:0] cfg_vtx_pt_min,
    input logic [1:0][PT_W-1:0] cfg_vtx_pt_max,
    input logic [1:0][QUAL_W-1:0] cfg_vtx_qual_min,
    input logic [1:0][3:0] cfg_vtx_window,

    output logic vertex_valid,
    output logic [EVENT_ID_W-1:0] vertex_event_id,
    output logic signed [Z0_W-1:0] vertex_z0,
    output logic vertex_empty
);

  dpf_lane_if #(.LINKS(N_LINKS)) lanes ();
  dpf_cfg_if cfg ();
  dpf_vertex_if vertex ();

  assign lanes.first = lanes_first;
  assign lanes.last = lanes_last;
  assign lanes.index = lanes_index;
  assign lanes.valid = lanes_valid;
  assign lanes.word = lanes_word;
  assign lanes.event_id = lanes_event_id;
  assign lanes.bx = lanes_bx;
  assign lanes.bank = lanes_bank;
  assign lanes.epoch = lanes_epoch;
  assign lanes.id_learned = lanes_id_learned;
  assign lanes.link_flags = lanes_link_flags;
  assign lanes.timing_err = lanes_timing_err;
  assign lanes.drops = lanes_drops;
  assign lanes.major_valid = lanes_major_valid;
  assign lanes.major_id = lanes_major_id;

  // Only the fields the unit reads are driven, so the rest of both banks is not brought out as ports
  for (genvar b = 0; b < 2; b++) begin : gen_bank
    assign cfg.bank[b].vtx_pt_min   = cfg_vtx_pt_min[b];
    assign cfg.bank[b].vtx_pt_max   = cfg_vtx_pt_max[b];
    assign cfg.bank[b].vtx_qual_min = cfg_vtx_qual_min[b];
    assign cfg.bank[b].vtx_window   = cfg_vtx_window[b];
  end

  assign vertex_valid = vertex.valid;
  assign vertex_event_id = vertex.event_id;
  assign vertex_z0 = vertex.z0;
  assign vertex_empty = vertex.empty;

  dpf_vertex u_vertex (
      .clk(clk),
      .rst(rst),
      .lanes(lanes),
      .cfg(cfg),
      .vertex(vertex)
  );

endmodule
