// Flat-ported dpf_timing for layout
module dpf_timing_flat
  import dpf_base_pkg::*;
#(
    parameter int unsigned ORBIT_BX = 3564
) (
    input logic clk,
    input logic rst,

    input logic bx_marker,
    input logic orbit_marker,

    input logic active_bank,
    input logic [EPOCH_W-1:0] epoch,

    output logic tim_locked,
    output logic tim_running,
    output logic tim_slot_start,
    output logic [6:0] tim_slot_cycle,
    output logic [BX_W-1:0] tim_slot_bx,
    output logic [EVENT_ID_W-1:0] tim_slot_count,
    output logic tim_slot_bank,
    output logic [EPOCH_W-1:0] tim_slot_epoch,
    output logic tim_orbit_pre,
    output logic tim_marker_err
);

  dpf_timing_if tim ();

  assign tim_locked = tim.locked;
  assign tim_running = tim.running;
  assign tim_slot_start = tim.slot_start;
  assign tim_slot_cycle = tim.slot_cycle;
  assign tim_slot_bx = tim.slot_bx;
  assign tim_slot_count = tim.slot_count;
  assign tim_slot_bank = tim.slot_bank;
  assign tim_slot_epoch = tim.slot_epoch;
  assign tim_orbit_pre = tim.orbit_pre;
  assign tim_marker_err = tim.marker_err;

  dpf_timing #(
      .ORBIT_BX(ORBIT_BX)
  ) u_timing (
      .clk(clk),
      .rst(rst),
      .bx_marker(bx_marker),
      .orbit_marker(orbit_marker),
      .active_bank(active_bank),
      .epoch(epoch),
      .tim(tim)
  );

endmodule
