// Formal wrapper of dpf_commit_engine
// Only bit 0 of each word is kept, so every copy cycle still writes a bit of its own while the banks stay small.
module dpf_commit_engine_formal
  import dpf_base_pkg::*;
#(
    parameter int unsigned ORBIT_BX = 6,
    parameter int unsigned MAX_INFLIGHT = 8,
    parameter int unsigned CFG_WORDS = 256,
    parameter int unsigned CFG_ADDR_W = 8
) (
    input logic clk,
    input logic rst_core,
    input logic rst_apb,
    input logic orbit_marker,
    input logic commit_start,
    input logic [CFG_WORDS-1:0][31:0] shadow,
    input logic [31:0] expected_crc,
    input logic slot_start,
    input logic event_done,
    input logic event_bank,
    input logic [CFG_ADDR_W-1:0] live_index
);

  localparam logic [CFG_WORDS-1:0][31:0] MASKS = {CFG_WORDS{32'h1}};
  localparam logic [CFG_WORDS-1:0][31:0] DEFAULTS = {{(CFG_WORDS - 3) {32'h0}}, 32'h1, 32'h0, 32'h0};

  localparam int unsigned ORBIT_CYCLES = ORBIT_BX * BX_CYCLES;
  localparam int unsigned ORBIT_W = $clog2(ORBIT_CYCLES);
  localparam int unsigned SINCE_W = $clog2(ORBIT_CYCLES + 1);

  logic [31:0] live_word;
  dpf_commit_phase_e phase;
  logic active_bank;
  logic [EPOCH_W-1:0] epoch;
  logic rejected;
  logic [31:0] last_crc;
  logic commit_applied;
  logic commit_rejected;
  logic [CFG_WORDS-1:0][31:0] bank_a;
  logic [CFG_WORDS-1:0][31:0] bank_b;
  logic orbit_pre;
  logic started;

  dpf_commit_engine #(
      .WORDS(CFG_WORDS),
      .ADDR_W(CFG_ADDR_W),
      .DEFAULTS(DEFAULTS),
      .MASKS(MASKS)
  ) dut (
      .clk(clk),
      .rst_core(rst_core),
      .rst_apb(rst_apb),
      .commit_start(commit_start),
      .shadow(shadow),
      .expected_crc(expected_crc),
      .slot_start(slot_start),
      .orbit_pre(orbit_pre),
      .event_done(event_done),
      .event_bank(event_bank),
      .live_index(live_index),
      .live_word(live_word),
      .phase(phase),
      .active_bank(active_bank),
      .epoch(epoch),
      .rejected(rejected),
      .last_crc(last_crc),
      .commit_applied(commit_applied),
      .commit_rejected(commit_rejected),
      .bank_a(bank_a),
      .bank_b(bank_b)
  );

  initial started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  // Orbit and events
  // The engine sees the orbit only through orbit_pre, so a short orbit proves the same and keeps the counters small.
  // As in the timing unit, a core reset unlocks the orbit, and the first orbit_marker after it locks the orbit and
  // becomes its cycle 0. Slot starts and event ends are left free apart from the in-flight limit, which covers any
  // event latency.
  logic locked;
  logic [ORBIT_W-1:0] orbit_count;

  initial begin
    locked = 1'b0;
    orbit_count = '0;
  end

  always_ff @(posedge clk) begin
    if (rst_core) begin
      locked <= 1'b0;
      orbit_count <= '0;
    end else if (!locked) begin
      if (orbit_marker) begin
        locked <= 1'b1;
        orbit_count <= ORBIT_W'(1);
      end
    end else begin
      orbit_count <= (orbit_count == ORBIT_W'(ORBIT_CYCLES - 1)) ? '0 : orbit_count + 1'b1;
    end
  end

  assign orbit_pre = locked && orbit_count == ORBIT_W'(ORBIT_CYCLES - 1);

  logic [3:0] inflight[2];
  always_ff @(posedge clk) begin
    for (int b = 0; b < 2; b++) begin
      if (rst_core) inflight[b] <= '0;
      else
        inflight[b] <= inflight[b] + 4'(slot_start && active_bank == 1'(b)) - 4'(event_done && event_bank == 1'(b));
    end
  end

  always_comb begin
    if (!started) assume (rst_core);
    if (event_done) assume (inflight[event_bank] != '0);
    if (slot_start) assume (5'(inflight[0]) + 5'(inflight[1]) < 5'(MAX_INFLIGHT));
  end

  // Commit time
  // We count from the first cycle in which a pending commit finds the inactive bank empty. The copy takes CFG_WORDS
  // cycles and the wait for the boundary less than an orbit, so the engine is idle again within BOUND cycles. The
  // count stays at 0 while unlocked, because a commit can wait any number of cycles for the first orbit marker.
  localparam int unsigned BOUND = CFG_WORDS + ORBIT_CYCLES;
  localparam int unsigned WAITED_W = $clog2(BOUND + 1);

  logic [WAITED_W-1:0] waited;

  always_ff @(posedge clk) begin
    if (rst_core || !locked || phase == COMMIT_IDLE || (phase == COMMIT_DRAIN && inflight[!active_bank] != '0)) begin
      waited <= '0;
    end else if (waited != WAITED_W'(BOUND)) begin
      waited <= waited + 1'b1;
    end
  end

  // History
  logic checked;
  logic active_q;
  logic [EPOCH_W-1:0] epoch_q;
  logic orbit_pre_q;
  logic abort_q;
  dpf_commit_phase_e phase_q;
  logic [3:0] inflight_q[2];
  logic [CFG_WORDS-1:0] stored_a;
  logic [CFG_WORDS-1:0] stored_b;
  logic [CFG_WORDS-1:0] stored_a_q;
  logic [CFG_WORDS-1:0] stored_b_q;

  for (genvar w = 0; w < CFG_WORDS; w++) begin : g_stored
    assign stored_a[w] = bank_a[w][0];
    assign stored_b[w] = bank_b[w][0];
  end

  initial checked = 1'b0;
  always_ff @(posedge clk) begin
    checked <= started && !rst_core;
    active_q <= active_bank;
    epoch_q <= epoch;
    orbit_pre_q <= orbit_pre;
    abort_q <= rst_core || rst_apb;
    phase_q <= phase;
    inflight_q <= inflight;
    stored_a_q <= stored_a;
    stored_b_q <= stored_b;
  end

  // Cycles since the last flip, where the return to bank A at a core reset is no flip
  logic flip;
  logic flipped;
  logic [SINCE_W-1:0] since_flip;

  assign flip = checked && active_bank != active_q;

  always_ff @(posedge clk) begin
    if (rst_core) begin
      flipped <= 1'b0;
      since_flip <= '0;
    end else if (flip) begin
      flipped <= 1'b1;
      since_flip <= SINCE_W'(1);
    end else if (since_flip != SINCE_W'(ORBIT_CYCLES)) begin
      since_flip <= since_flip + 1'b1;
    end
  end

  // Properties
  always_comb begin
    if (checked) begin
      // Flips only at the boundary, at most one per orbit, and the epoch moves with them
      if (flip) assert (orbit_pre_q);
      if (flip && flipped) assert (since_flip == SINCE_W'(ORBIT_CYCLES));
      assert ((epoch != epoch_q) == flip);
      if (flip) assert (epoch == epoch_q + 1'b1);

      // Progress once the inactive bank has drained, and the orbit wait ends at the boundary
      if (!abort_q && phase_q == COMMIT_DRAIN && inflight_q[!active_q] == '0) assert (phase == COMMIT_COPY);
      if (!abort_q && phase_q == COMMIT_ORBIT && orbit_pre_q) assert (phase == COMMIT_IDLE);
      if (!abort_q && phase_q == COMMIT_COPY) assert (phase != COMMIT_DRAIN);

      // A bank changes only after a copy cycle in which it was inactive and held by no event in flight. A slot
      // starting in that cycle took the other bank.
      if (stored_a != stored_a_q) assert (phase_q == COMMIT_COPY && active_q && inflight_q[0] == '0);
      if (stored_b != stored_b_q) assert (phase_q == COMMIT_COPY && !active_q && inflight_q[1] == '0);
    end
    if (started && !rst_core) begin
      // The copy and the orbit wait see no event in flight on the inactive bank
      if (phase == COMMIT_COPY || phase == COMMIT_ORBIT) assert (inflight[!active_bank] == '0);

      // A pending commit ends within BOUND cycles of the inactive bank emptying
      if (phase != COMMIT_IDLE) assert (waited < WAITED_W'(BOUND));
    end
  end

  // Induction helpers
  // In the copy the wait is at most one more than the copy index, and less when the lock came during the commit.
  // In the orbit wait it stays behind the orbit position. The flip count follows the orbit position until it
  // saturates.
  always_comb begin
    assert (orbit_count < ORBIT_W'(ORBIT_CYCLES));
    if (!locked) assert (orbit_count == '0);
    if (started && !rst_core) begin
      if (!locked) assert (waited == '0 && !flipped);
      if (phase != COMMIT_COPY) assert (dut.copy_index == '0);
      if (phase == COMMIT_DRAIN) assert (waited == '0);
      if (phase == COMMIT_COPY) assert (waited <= WAITED_W'(dut.copy_index) + 1'b1);
      if (phase == COMMIT_ORBIT) assert (waited <= WAITED_W'(CFG_WORDS) + WAITED_W'(orbit_count));
      assert (dut.inflight[0] == inflight[0] && dut.inflight[1] == inflight[1]);
      assert (5'(inflight[0]) + 5'(inflight[1]) <= 5'(MAX_INFLIGHT));
      if (flipped && orbit_count == '0) assert (since_flip == SINCE_W'(ORBIT_CYCLES));
      if (flipped && orbit_count != '0) assert (since_flip == SINCE_W'(ORBIT_CYCLES) || since_flip == orbit_count);
      if (active_bank != active_q) assert (!checked || orbit_count == '0);
    end
  end

endmodule
