// Flat-ported dpf_tf_status for synthesis
module dpf_tf_status_flat
  import dpf_base_pkg::*;
  import dpf_tf_pkg::*;
(
    input logic clk,
    input logic rst,

    input logic lanes_first,
    input logic lanes_last,
    input logic [EVENT_ID_W-1:0] lanes_event_id,
    input logic [BX_W-1:0] lanes_bx,
    input logic lanes_bank,
    input logic [EPOCH_W-1:0] lanes_epoch,
    input logic lanes_id_learned,
    input logic [3*N_LAYERS-1:0] lanes_link_flags,
    input logic lanes_timing_err,
    input logic [COUNT_W-1:0] lanes_drops,
    input logic lanes_major_valid,
    input logic [EVENT_ID_W-1:0] lanes_major_id,

    input logic front_valid,
    input logic [COUNT_W-1:0] front_excess,
    input logic [OVERFLOW_W-1:0] front_overflow,
    input logic [N_LANES-1:0][CAND_W-1:0] front_candidates,
    input logic [N_LANES-1:0][CAND_W-1:0] front_truncated,

    input logic [N_LANES-1:0][TRACKS_W-1:0] kept,
    input logic [N_LANES-1:0][TRACKS_W-1:0] rejected,
    input logic [N_LANES-1:0][TRACKS_W-1:0] duplicates,

    output logic frame_start,
    output logic [63:0] frame_header,

    output logic status_valid,
    output dpf_tf_status_t status,
    output logic event_bank
);

  dpf_lane_if #(.LINKS(N_LAYERS)) lanes ();
  dpf_tf_front_if front ();

  // The status reads the event tag of the lanes only
  assign lanes.first = lanes_first;
  assign lanes.last = lanes_last;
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

  assign front.valid = front_valid;
  assign front.excess = front_excess;
  assign front.overflow = front_overflow;
  assign front.candidates = front_candidates;
  assign front.truncated = front_truncated;

  dpf_tf_status u_status (
      .clk(clk),
      .rst(rst),
      .lanes(lanes),
      .front(front),
      .kept(kept),
      .rejected(rejected),
      .duplicates(duplicates),
      .frame_start(frame_start),
      .frame_header(frame_header),
      .status_valid(status_valid),
      .status(status),
      .event_bank(event_bank)
  );

endmodule
