// Assertions on the slot schedule of dpf_timing
module dpf_timing_chk
  import dpf_base_pkg::*;
#(
    parameter int unsigned ORBIT_BX = 3564
) (
    input logic clk,
    input logic rst,
    input logic locked,
    input logic running,
    input logic slot_start,
    input logic [6:0] slot_cycle,
    input logic [BX_W-1:0] slot_bx,
    input logic [EVENT_ID_W-1:0] slot_count,
    input logic slot_bank,
    input logic [EPOCH_W-1:0] slot_epoch,
    input logic orbit_pre,
    input logic marker_err,
    input logic [3:0] cycle,
    input logic [BX_W-1:0] bx
);

  localparam int unsigned SLOT_STEP = (SLOT_BX < ORBIT_BX) ? SLOT_BX : 0;

  // Counter ranges
  a_cycle_range :
  assert property (@(posedge clk) disable iff (rst) cycle < 4'(BX_CYCLES));
  a_bx_range :
  assert property (@(posedge clk) disable iff (rst) bx < BX_W'(ORBIT_BX));
  a_slot_cycle_range :
  assert property (@(posedge clk) disable iff (rst) slot_cycle < 7'(SLOT_CYCLES));

  // Lock and run never drop without a reset
  a_lock_holds :
  assert property (@(posedge clk) disable iff (rst) locked |=> locked);
  a_run_holds :
  assert property (@(posedge clk) disable iff (rst) running |=> running);
  a_run_needs_lock :
  assert property (@(posedge clk) disable iff (rst) running |-> locked);
  a_err_needs_lock :
  assert property (@(posedge clk) disable iff (rst) marker_err |-> locked);

  // Counters advance by one every cycle after lock
  a_slot_cycle_step :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) && locked && $past(
      locked
  ) |-> slot_cycle == (($past(
      slot_cycle
  ) == 7'(SLOT_CYCLES - 1)) ? 7'd0 : $past(
      slot_cycle
  ) + 7'd1));
  a_slot_cycle_phase :
  assert property (@(posedge clk) disable iff (rst) locked && cycle == '0 && 32'(bx) % SLOT_BX == 0 |-> slot_cycle == '0);

  // Slot start strobe
  a_start_at_zero :
  assert property (@(posedge clk) disable iff (rst) slot_start |-> running && slot_cycle == '0);
  a_start_every_slot :
  assert property (@(posedge clk) disable iff (rst) running && slot_cycle == '0 |-> slot_start);
  a_start_spacing :
  assert property (@(posedge clk) disable iff (rst) slot_start |=> !slot_start [* SLOT_CYCLES - 1] ##1 slot_start);

  // Slot fields
  a_bx_of_slot :
  assert property (@(posedge clk) disable iff (rst) slot_start |-> slot_bx == bx && cycle == '0);
  a_slot_bx_step :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) && slot_start && $past(
      running
  ) |-> slot_bx == (($past(
      slot_bx
  ) + BX_W'(SLOT_STEP)) % BX_W'(ORBIT_BX)));
  a_slot_count_step :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) && slot_start && $past(
      running
  ) |-> slot_count == $past(
      slot_count
  ) + 1'b1);
  a_slot_count_first :
  assert property (@(posedge clk) disable iff (rst) !$past(rst) && slot_start && !$past(running) |-> slot_count == '0);
  a_bank_stable :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) && !$past(
      slot_start
  ) |-> $stable(
      slot_bank
  ) && $stable(
      slot_epoch
  ));

  // Orbit boundary warning
  a_orbit_pre :
  assert property (@(posedge clk) disable iff (rst) orbit_pre |=> slot_start && slot_bx == '0);
  a_orbit_pre_seen :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) && slot_start && slot_bx == '0 && $past(
      locked
  ) |-> $past(
      orbit_pre
  ));

endmodule

bind dpf_timing dpf_timing_chk #(
    .ORBIT_BX(ORBIT_BX)
) u_timing_chk (
    .clk(clk),
    .rst(rst),
    .locked(tim.locked),
    .running(tim.running),
    .slot_start(tim.slot_start),
    .slot_cycle(tim.slot_cycle),
    .slot_bx(tim.slot_bx),
    .slot_count(tim.slot_count),
    .slot_bank(tim.slot_bank),
    .slot_epoch(tim.slot_epoch),
    .orbit_pre(tim.orbit_pre),
    .marker_err(tim.marker_err),
    .cycle(cycle_q),
    .bx(bx_q)
);
