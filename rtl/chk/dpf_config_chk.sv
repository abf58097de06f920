// Assertions of the configuration unit, bound into dpf_config
module dpf_config_chk
  import dpf_pkg::*;
#(
    parameter int unsigned ORBIT_BX = 3564
) (
    input logic clk,
    input logic rst_core,
    input logic rst_apb,

    input logic locked,
    input logic slot_start,
    input logic orbit_pre,
    input logic event_done,
    input logic event_bank,

    input dpf_commit_phase_e phase,
    input logic active_bank,
    input logic [EPOCH_W-1:0] epoch,
    input logic [CFG_WORDS-1:0][31:0] shadow,
    input logic [CFG_WORDS-1:0][31:0] bank_a,
    input logic [CFG_WORDS-1:0][31:0] bank_b
);

  localparam int unsigned ORBIT_CYCLES = ORBIT_BX * BX_CYCLES;
  localparam int unsigned SINCE_W = $clog2(ORBIT_CYCLES + 1);
  localparam int unsigned COMMIT_BOUND = CFG_WORDS + ORBIT_CYCLES;
  localparam int unsigned WAITED_W = $clog2(COMMIT_BOUND + 1);

  logic [1:0][7:0] inflight;
  logic [SINCE_W-1:0] since_flip;
  logic flipped;
  logic flip;
  logic active_q;

  // Reference in-flight counts
  for (genvar b = 0; b < 2; b++) begin : g_inflight
    localparam logic BANK = 1'(b);

    always_ff @(posedge clk) begin
      if (rst_core) begin
        inflight[b] <= '0;
      end else begin
        inflight[b] <= inflight[b] + 8'(slot_start && (active_bank == BANK)) - 8'(event_done && (event_bank == BANK));
      end
    end
  end

  // Cycles since the last flip
  assign flip = active_bank != active_q;

  always_ff @(posedge clk) begin
    active_q <= active_bank;
    if (rst_core) begin
      since_flip <= '0;
      flipped <= 1'b0;
    end else if (flip) begin
      since_flip <= SINCE_W'(1);
      flipped <= 1'b1;
    end else if (since_flip != SINCE_W'(ORBIT_CYCLES)) begin
      since_flip <= since_flip + 1'b1;
    end
  end

  // Cycles of a pending commit since the inactive bank emptied
  // The count stays at 0 while the timing is unlocked. A commit accepted before the lock can wait any number of
  // cycles for the first orbit marker, and its bound starts with the orbit counters.
  logic [WAITED_W-1:0] waited;

  always_ff @(posedge clk) begin
    if (rst_core || !locked || phase == COMMIT_IDLE || (phase == COMMIT_DRAIN && inflight[!active_bank] != 0)) begin
      waited <= '0;
    end else if (waited != WAITED_W'(COMMIT_BOUND)) begin
      waited <= waited + 1'b1;
    end
  end

  // Flips and epoch
  a_flip_spacing :
  assert property (@(posedge clk) disable iff (rst_core) !$past(
      rst_core
  ) && flip && flipped |-> since_flip == SINCE_W'(ORBIT_CYCLES));

  a_flip_at_boundary :
  assert property (@(posedge clk) disable iff (rst_core) !$past(rst_core) && flip |-> $past(orbit_pre));

  a_epoch_at_boundary :
  assert property (@(posedge clk) disable iff (rst_core) !$past(
      rst_core
  ) && $changed(
      epoch
  ) |-> $past(
      orbit_pre
  ) && flip && (epoch == $past(
      epoch
  ) + 1'b1));

  // Copy target
  a_copy_not_active_a :
  assert property (@(posedge clk) disable iff (rst_core) !$past(
      rst_core
  ) && $changed(
      bank_a
  ) |-> $past(
      active_bank
  ) && ($past(
      inflight[0]
  ) == 0) && ($past(
      phase
  ) == COMMIT_COPY));

  a_copy_not_active_b :
  assert property (@(posedge clk) disable iff (rst_core) !$past(
      rst_core
  ) && $changed(
      bank_b
  ) |-> !$past(
      active_bank
  ) && ($past(
      inflight[1]
  ) == 0) && ($past(
      phase
  ) == COMMIT_COPY));

  a_shadow_locked :
  assert property (@(posedge clk) disable iff (rst_apb) !$past(
      rst_apb
  ) && ($past(
      phase
  ) != COMMIT_IDLE) |-> $stable(
      shadow
  ));

  // A commit ends within the copy and one orbit once the inactive bank is empty
  a_commit_bound :
  assert property (@(posedge clk) disable iff (rst_core || rst_apb) phase != COMMIT_IDLE |->
                   waited < WAITED_W'(COMMIT_BOUND));

  // In-flight bookkeeping
  a_no_underflow :
  assert property (@(posedge clk) disable iff (rst_core) event_done |-> inflight[event_bank] != 0);

  a_inflight_bound :
  assert property (@(posedge clk) disable iff (rst_core) inflight[0] + inflight[1] <= 8'd8);

endmodule

bind dpf_config dpf_config_chk #(
    .ORBIT_BX(ORBIT_BX)
) u_config_chk (
    .clk(clk),
    .rst_core(rst_core),
    .rst_apb(rst_apb),
    .locked(tim.locked),
    .slot_start(tim.slot_start),
    .orbit_pre(tim.orbit_pre),
    .event_done(stat.event_done),
    .event_bank(stat.tag.bank),
    .phase(phase),
    .active_bank(active_bank),
    .epoch(epoch),
    .shadow(shadow),
    .bank_a(bank_a),
    .bank_b(bank_b)
);
