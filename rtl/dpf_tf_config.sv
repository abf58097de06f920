// Configuration and control of the track finder
//
// The common register file and commit engine hold the shadow bank and the two live banks of 512 words, and this
// module gives them the track finder's build registers, counters and interrupt sources. Every event count and the
// link and timing interrupts are taken from the event status at S + 199, which is also where the event leaves the
// commit engine's in-flight count. The live banks are decoded into fields for the datapath.
module dpf_tf_config
  import dpf_base_pkg::*;
  import dpf_tf_pkg::*;
#(
    parameter int unsigned N_QPT = 16,
    parameter int unsigned N_PHI = 32,
    parameter int unsigned N_STUBS = 64,
    parameter int unsigned ORBIT_BX = 3564
) (
    input logic clk,
    input logic rst_core,
    input logic rst_apb,

    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [TF_APB_ADDR_W-1:0] paddr,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    /* verilator lint_off UNUSED */  // protection attributes are ignored
    input logic [2:0] pprot,
    /* verilator lint_on UNUSED */
    output logic [31:0] prdata,
    output logic pready,
    output logic pslverr,

    output logic irq,

    dpf_timing_if.sink tim,
    input logic id_learned,

    input logic status_valid,
    /* verilator lint_off UNUSED */  // the tag fields of the status are not counted
    input dpf_tf_status_t status,
    /* verilator lint_on UNUSED */
    input logic event_bank,

    output logic active_bank,
    output logic [EPOCH_W-1:0] epoch,
    dpf_tf_cfg_if.source cfg
);

  localparam logic [31:0] BUILD0 = {8'd0, 8'(N_STUBS), 8'(N_PHI), 8'(N_QPT)};
  localparam logic [31:0] BUILD1 = {4'd0, 12'(ORBIT_BX), 8'd0, 8'(LANE_TRACKS)};
  localparam logic [TF_CFG_WORDS-1:0][31:0] CFG_DEFAULTS = dpf_tf_cfg_defaults(N_QPT);
  localparam logic [TF_CFG_WORDS-1:0][31:0] CFG_MASKS = dpf_tf_cfg_masks();

  dpf_commit_phase_e phase;
  logic rejected;
  logic [31:0] last_crc;
  logic commit_applied;
  logic commit_rejected;
  logic commit_start;
  logic [TF_CFG_WORDS-1:0][31:0] shadow;
  logic [31:0] expected_crc;
  logic [TF_CFG_ADDR_W-1:0] live_index;
  logic [31:0] live_word;
  logic [TF_CFG_WORDS-1:0][31:0] bank_a;
  logic [TF_CFG_WORDS-1:0][31:0] bank_b;
  logic [IRQ_W-1:0] irq_set;
  logic [TF_N_COUNTERS-1:0][TF_INC_W-1:0] counter_increment;

  // Interrupt sources
  always_comb begin
    irq_set = '0;
    irq_set[IRQ_APPLIED] = commit_applied;
    irq_set[IRQ_REJECTED] = commit_rejected;
    irq_set[IRQ_LINK] = status_valid && (status.link_flags != '0);
    irq_set[IRQ_TIMING] = status_valid && status.timing_err;
  end

  // Counter increments
  always_comb begin
    counter_increment = '0;
    if (status_valid) begin
      counter_increment[TC_EVENTS] = TF_INC_W'(1);
      counter_increment[TC_DROPPED] = TF_INC_W'(status.dropped);
      counter_increment[TC_OVERFLOW] = TF_INC_W'(status.overflow);
      counter_increment[TC_CANDIDATES] = TF_INC_W'(status.candidates[0]) + TF_INC_W'(status.candidates[1]);
      counter_increment[TC_TRUNCATED] = TF_INC_W'(status.truncated[0]) + TF_INC_W'(status.truncated[1]);
      counter_increment[TC_REJECTED] = TF_INC_W'(status.rejected[0]) + TF_INC_W'(status.rejected[1]);
      counter_increment[TC_DUPLICATES] = TF_INC_W'(status.duplicates[0]) + TF_INC_W'(status.duplicates[1]);
      counter_increment[TC_TRACKS] = TF_INC_W'(status.tracks[0]) + TF_INC_W'(status.tracks[1]);
      for (int unsigned l = 0; l < N_LAYERS; l++) begin
        counter_increment[TC_LINK_BASE+l] = TF_INC_W'(status.link_flags[3*l+:3] != 3'd0);
      end
    end
    counter_increment[TC_TIMING] = TF_INC_W'(tim.marker_err);
    counter_increment[TC_APPLIED] = TF_INC_W'(commit_applied);
    counter_increment[TC_COMMITS_REJECTED] = TF_INC_W'(commit_rejected);
  end

  dpf_apb_regs #(
      .ADDR_W(TF_APB_ADDR_W),
      .WORDS(TF_CFG_WORDS),
      .BLOCK_ID(TF_BLOCK_ID),
      .BUILD0(BUILD0),
      .BUILD1(BUILD1),
      .N_COUNTERS(TF_N_COUNTERS),
      .INC_W(TF_INC_W),
      .DEFAULTS(CFG_DEFAULTS),
      .MASKS(CFG_MASKS)
  ) u_regs (
      .clk(clk),
      .rst_core(rst_core),
      .rst_apb(rst_apb),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .locked(tim.locked),
      .id_learned(id_learned),
      .irq_set(irq_set),
      .counter_increment(counter_increment),
      .phase(phase),
      .active_bank(active_bank),
      .epoch(epoch),
      .rejected(rejected),
      .last_crc(last_crc),
      .commit_start(commit_start),
      .shadow(shadow),
      .expected_crc(expected_crc),
      .live_index(live_index),
      .live_word(live_word)
  );

  dpf_commit_engine #(
      .WORDS(TF_CFG_WORDS),
      .ADDR_W(TF_CFG_ADDR_W),
      .DEFAULTS(CFG_DEFAULTS),
      .MASKS(CFG_MASKS)
  ) u_engine (
      .clk(clk),
      .rst_core(rst_core),
      .rst_apb(rst_apb),
      .commit_start(commit_start),
      .shadow(shadow),
      .expected_crc(expected_crc),
      .slot_start(tim.slot_start),
      .orbit_pre(tim.orbit_pre),
      .event_done(status_valid),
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

  // Decoded live banks
  assign cfg.bank[0] = dpf_tf_cfg_decode(bank_a);
  assign cfg.bank[1] = dpf_tf_cfg_decode(bank_b);

endmodule
