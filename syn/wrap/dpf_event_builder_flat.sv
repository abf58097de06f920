// Flat-ported dpf_event_builder for layout, in the link setup of dpf_top
module dpf_event_builder_flat
  import dpf_pkg::*;
(
    input logic clk,
    input logic rst,

    input logic [N_LINKS-1:0] link_valid,
    input logic [N_LINKS-1:0] link_eoe,
    input logic [N_LINKS-1:0][63:0] link_data,

    input logic tim_locked,
    input logic tim_running,
    input logic tim_slot_start,
    input logic [6:0] tim_slot_cycle,
    input logic [BX_W-1:0] tim_slot_bx,
    input logic [EVENT_ID_W-1:0] tim_slot_count,
    input logic tim_slot_bank,
    input logic [EPOCH_W-1:0] tim_slot_epoch,
    input logic tim_orbit_pre,
    input logic tim_marker_err,

    output logic lanes_first,
    output logic lanes_last,
    output logic [5:0] lanes_index,
    output logic [N_LINKS-1:0] lanes_valid,
    output logic [N_LINKS-1:0][63:0] lanes_word,
    output logic [EVENT_ID_W-1:0] lanes_event_id,
    output logic [BX_W-1:0] lanes_bx,
    output logic lanes_bank,
    output logic [EPOCH_W-1:0] lanes_epoch,
    output logic lanes_id_learned,
    output logic [3*N_LINKS-1:0] lanes_link_flags,
    output logic lanes_timing_err,
    output logic [COUNT_W-1:0] lanes_drops,
    output logic lanes_major_valid,
    output logic [EVENT_ID_W-1:0] lanes_major_id,

    output logic id_learned
);

  dpf_timing_if tim ();
  dpf_lane_if #(.LINKS(N_LINKS)) lanes ();

  assign tim.locked = tim_locked;
  assign tim.running = tim_running;
  assign tim.slot_start = tim_slot_start;
  assign tim.slot_cycle = tim_slot_cycle;
  assign tim.slot_bx = tim_slot_bx;
  assign tim.slot_count = tim_slot_count;
  assign tim.slot_bank = tim_slot_bank;
  assign tim.slot_epoch = tim_slot_epoch;
  assign tim.orbit_pre = tim_orbit_pre;
  assign tim.marker_err = tim_marker_err;

  assign lanes_first = lanes.first;
  assign lanes_last = lanes.last;
  assign lanes_index = lanes.index;
  assign lanes_valid = lanes.valid;
  assign lanes_word = lanes.word;
  assign lanes_event_id = lanes.event_id;
  assign lanes_bx = lanes.bx;
  assign lanes_bank = lanes.bank;
  assign lanes_epoch = lanes.epoch;
  assign lanes_id_learned = lanes.id_learned;
  assign lanes_link_flags = lanes.link_flags;
  assign lanes_timing_err = lanes.timing_err;
  assign lanes_drops = lanes.drops;
  assign lanes_major_valid = lanes.major_valid;
  assign lanes_major_id = lanes.major_id;

  dpf_event_builder #(
      .LINKS(N_LINKS),
      .LINK_TYPES(LINK_TYPES),
      .VOTE(ID_VOTE)
  ) u_event_builder (
      .clk(clk),
      .rst(rst),
      .link_valid(link_valid),
      .link_eoe(link_eoe),
      .link_data(link_data),
      .tim(tim),
      .lanes(lanes),
      .id_learned(id_learned)
  );

endmodule
