// Bunch-crossing and slot counters, locked to the orbit marker
module dpf_timing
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

    dpf_timing_if.source tim
);

  localparam int unsigned CYCLE_W = $clog2(BX_CYCLES);
  localparam int unsigned SLOT_CYCLE_W = 7;
  localparam logic [CYCLE_W-1:0] LAST_CYCLE = CYCLE_W'(BX_CYCLES - 1);
  localparam logic [BX_W-1:0] LAST_BX = BX_W'(ORBIT_BX - 1);
  localparam logic [SLOT_CYCLE_W-1:0] LAST_SLOT_CYCLE = SLOT_CYCLE_W'(SLOT_CYCLES - 1);

  logic locked_q;
  logic running_q;
  logic [CYCLE_W-1:0] cycle_q;
  logic [BX_W-1:0] bx_q;
  logic [SLOT_CYCLE_W-1:0] slot_cycle_q;

  logic slot_start_q;
  logic orbit_pre_q;
  logic [BX_W-1:0] slot_bx_q;
  logic [EVENT_ID_W-1:0] slot_count_q;
  logic slot_bank_q;
  logic [EPOCH_W-1:0] slot_epoch_q;

  logic cycle_last;
  logic slot_last;
  logic [BX_W-1:0] bx_next;

  assign cycle_last = (cycle_q == LAST_CYCLE);
  assign slot_last = (slot_cycle_q == LAST_SLOT_CYCLE);
  assign bx_next = (bx_q == LAST_BX) ? '0 : bx_q + 1'b1;

  // Free-running counters
  // The locking cycle is cycle 0 of BX 0, so the counters leave it already at cycle 1.
  always_ff @(posedge clk) begin
    if (rst) begin
      locked_q <= 1'b0;
      cycle_q <= '0;
      bx_q <= '0;
      slot_cycle_q <= '0;
    end else if (!locked_q) begin
      if (orbit_marker) begin
        locked_q <= 1'b1;
        cycle_q <= CYCLE_W'(1);
        bx_q <= '0;
        slot_cycle_q <= SLOT_CYCLE_W'(1);
      end
    end else begin
      cycle_q <= cycle_last ? '0 : cycle_q + 1'b1;
      if (cycle_last) begin
        bx_q <= bx_next;
      end
      slot_cycle_q <= slot_last ? '0 : slot_cycle_q + 1'b1;
    end
  end

  // Slot strobes
  always_ff @(posedge clk) begin
    if (rst) begin
      running_q <= 1'b0;
      slot_start_q <= 1'b0;
      orbit_pre_q <= 1'b0;
      slot_count_q <= '0;
    end else begin
      slot_start_q <= locked_q && slot_last;
      orbit_pre_q  <= locked_q && (slot_cycle_q == LAST_SLOT_CYCLE - 1'b1) && (bx_q == LAST_BX);
      if (locked_q && slot_last) begin
        running_q <= 1'b1;
        slot_count_q <= running_q ? slot_count_q + 1'b1 : '0;
      end
    end
  end

  // Slot fields
  always_ff @(posedge clk) begin
    if (locked_q && slot_last) begin
      slot_bx_q <= bx_next;
    end
    if (slot_start_q) begin
      slot_bank_q  <= active_bank;
      slot_epoch_q <= epoch;
    end
  end

  assign tim.locked = locked_q;
  assign tim.running = running_q;
  assign tim.slot_start = slot_start_q;
  assign tim.slot_cycle = slot_cycle_q;
  assign tim.slot_bx = slot_bx_q;
  assign tim.slot_count = slot_count_q;
  assign tim.slot_bank = slot_bank_q;
  assign tim.slot_epoch = slot_epoch_q;
  assign tim.orbit_pre = orbit_pre_q;

  // Marker check against the counters
  assign tim.marker_err = locked_q && !rst &&
      ((bx_marker != (cycle_q == '0)) || (orbit_marker != ((cycle_q == '0) && (bx_q == '0))));

endmodule
