// Formal wrapper of dpf_commit_engine
module dpf_commit_engine_formal
  import dpf_pkg::*;
#(
    parameter int unsigned ORBIT_CYCLES = 24,
    parameter int unsigned MAX_INFLIGHT = 8) (
    input logic clk,
    input logic rst_core,
    input logic rst_apb,
    input logic commit_start,
    input dpf_cfg_t shadow,
    input logic [31:0] expected_crc,
    input logic slot_start,
    input logic event_done,
    input logic event_bank,
    input logic [CFG_ADDR_W-1:0] live_index
);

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
  dpf_cfg_t bank_a;
  dpf_cfg_t bank_b;
  logic orbit_pre;
  logic started;

  dpf_commit_engine #(
      .N_REGIONS(4)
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

  // Orbit
  // The engine sees the orbit only through orbit_pre, so a short orbit proves the same and keeps the counters small.
  // The boundary comes once per orbit. Slot starts and event ends are left free apart from the in-flight limits,
  // which covers any latency and any reset of the timing unit.
  logic [ORBIT_W-1:0] orbit_count;
  initial orbit_count = '0;
  always_ff @(posedge clk) orbit_count <= (orbit_count == ORBIT_W'(ORBIT_CYCLES - 1)) ? '0 : orbit_count + 1'b1;
  assign orbit_pre = orbit_count == ORBIT_W'(ORBIT_CYCLES - 1);

  // Reference in-flight counts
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
    if (slot_start) assume (inflight[0] + inflight[1] < 4'(MAX_INFLIGHT));
  end

  // History
  logic active_q;
  logic [EPOCH_W-1:0] epoch_q;
  logic orbit_pre_q;
  logic rst_core_q;
  logic abort_q;
  dpf_commit_phase_e phase_q;
  logic [3:0] inflight_q[2];
  logic flipped;
  logic [SINCE_W-1:0] since_flip;

  always_ff @(posedge clk) begin
    active_q <= active_bank;
    epoch_q <= epoch;
    orbit_pre_q <= orbit_pre;
    rst_core_q <= rst_core;
    abort_q <= rst_core || rst_apb;
    phase_q <= phase;
    inflight_q <= inflight;
  end

  always_ff @(posedge clk) begin
    if (rst_core) begin
      flipped <= 1'b0;
      since_flip <= '0;
    end else if (active_bank != active_q) begin
      flipped <= 1'b1;
      since_flip <= SINCE_W'(1);
    end else if (since_flip != SINCE_W'(ORBIT_CYCLES)) begin
      since_flip <= since_flip + 1'b1;
    end
  end

  // Properties
  always_comb begin
    if (started && !rst_core_q) begin
      // Flips only at the boundary, at most one per orbit
      if (active_bank != active_q) assert (orbit_pre_q);
      if (active_bank != active_q && flipped) assert (since_flip == SINCE_W'(ORBIT_CYCLES));

      // Epoch moves with the flip only
      assert ((epoch != epoch_q) == (active_bank != active_q));
      if (epoch != epoch_q) assert (epoch == epoch_q + 1'b1);

      // The copy and the orbit wait see no event in flight on the inactive bank
      if (phase == COMMIT_COPY || phase == COMMIT_ORBIT) assert (inflight[!active_bank] == '0);

      // Progress once the inactive bank has drained, and the orbit wait ends at the boundary
      if (!abort_q && phase_q == COMMIT_DRAIN && inflight_q[!active_q] == '0) assert (phase == COMMIT_COPY);
      if (!abort_q && phase_q == COMMIT_ORBIT && orbit_pre_q) assert (phase == COMMIT_IDLE);
      if (!abort_q && phase_q == COMMIT_COPY) assert (phase != COMMIT_DRAIN);

    end
  end

endmodule
