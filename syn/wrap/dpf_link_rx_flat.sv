// Flat-ported dpf_link_rx for layout
module dpf_link_rx_flat
  import dpf_base_pkg::*;
(
    input logic clk,
    input logic rst,

    input logic valid,
    input logic eoe,
    input logic [63:0] data,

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
    input logic learned,
    input logic [EVENT_ID_W-1:0] expected_id,

    output logic push,
    output logic [63:0] push_word,
    output logic push_parity,
    output logic [5:0] push_index,

    output logic drop,
    output logic drop_parity,

    output logic [1:0][2:0] flags,
    output logic header_ok,
    output logic [EVENT_ID_W-1:0] header_id
);

  dpf_timing_if tim ();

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

  dpf_link_rx u_link_rx (
      .clk(clk),
      .rst(rst),
      .valid(valid),
      .eoe(eoe),
      .data(data),
      .tim(tim),
      .learned(learned),
      .expected_id(expected_id),
      .push(push),
      .push_word(push_word),
      .push_parity(push_parity),
      .push_index(push_index),
      .drop(drop),
      .drop_parity(drop_parity),
      .flags(flags),
      .header_ok(header_ok),
      .header_id(header_id)
  );

endmodule
