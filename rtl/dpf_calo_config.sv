// Configuration and control of the calorimeter trigger
//
// The common register file and commit engine hold the shadow bank and the two live banks of 128 words, and this
// module gives them the calorimeter trigger's build registers, counters and interrupt sources. Every event count and
// the link and timing interrupts are taken from the event status at S + OUT_DELAY, which is also where the event
// leaves the commit engine's in-flight count. The live banks are decoded into fields for the datapath.
module dpf_calo_config
  import dpf_base_pkg::*;
  import dpf_calo_pkg::*;
#(
    parameter int unsigned N_ETA = 32,
    parameter int unsigned N_CORE = 8,
    parameter int unsigned N_JETS = 12,
    parameter int unsigned OUT_DELAY = OUT_DELAY_DEFAULT,
    parameter int unsigned ORBIT_BX = 3564
) (
    input logic clk,
    input logic rst_core,
    input logic rst_apb,

    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [CALO_APB_ADDR_W-1:0] paddr,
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
    input dpf_calo_status_t status,
    /* verilator lint_on UNUSED */
    input logic event_bank,

    output logic active_bank,
    output logic [EPOCH_W-1:0] epoch,
    dpf_calo_cfg_if.source cfg
);

  localparam logic [31:0] BUILD0 = {8'd0, 8'(N_JETS), 8'(N_CORE), 8'(N_ETA)};
  localparam logic [31:0] BUILD1 = {4'd0, 12'(ORBIT_BX), 6'd0, 10'(OUT_DELAY)};
  localparam logic [CALO_CFG_WORDS-1:0][31:0] CFG_DEFAULTS = dpf_calo_cfg_defaults();
  localparam logic [CALO_CFG_WORDS-1:0][31:0] CFG_MASKS = dpf_calo_cfg_masks();

  dpf_commit_phase_e phase;
  logic rejected;
  logic [31:0] last_crc;
  logic commit_applied;
  logic commit_rejected;
  logic commit_start;
  logic [CALO_CFG_WORDS-1:0][31:0] shadow;
  logic [31:0] expected_crc;
  logic [CALO_CFG_ADDR_W-1:0] live_index;
  logic [31:0] live_word;
  logic [CALO_CFG_WORDS-1:0][31:0] bank_a;
  logic [CALO_CFG_WORDS-1:0][31:0] bank_b;
  logic [IRQ_W-1:0] irq_set;
  logic [CALO_N_COUNTERS-1:0][CALO_INC_W-1:0] counter_increment;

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
      counter_increment[CC_EVENTS] = CALO_INC_W'(1);
      counter_increment[CC_DROPPED] = CALO_INC_W'(status.dropped);
      counter_increment[CC_MASKED] = CALO_INC_W'(status.masked);
      counter_increment[CC_SATURATED] = CALO_INC_W'(status.saturated);
      counter_increment[CC_EM_SENT] = CALO_INC_W'(status.em_sent);
      counter_increment[CC_EM_FAILED] = CALO_INC_W'(status.em_failed);
      counter_increment[CC_HAD_SENT] = CALO_INC_W'(status.had_sent);
      counter_increment[CC_JETS_FOUND] = CALO_INC_W'(status.jets_found);
      counter_increment[CC_JETS_BELOW] = CALO_INC_W'(status.jets_below);
      counter_increment[CC_JETS_SENT] = CALO_INC_W'(status.jets_sent);
      counter_increment[CC_JETS_TRUNCATED] = CALO_INC_W'(status.jets_truncated);
      for (int unsigned l = 0; l < CALO_LINKS; l++) begin
        counter_increment[CC_LINK_BASE+l] = CALO_INC_W'(status.link_flags[3*l+:3] != 3'd0);
      end
    end
    counter_increment[CC_TIMING] = CALO_INC_W'(tim.marker_err);
    counter_increment[CC_APPLIED] = CALO_INC_W'(commit_applied);
    counter_increment[CC_COMMITS_REJECTED] = CALO_INC_W'(commit_rejected);
  end

  dpf_apb_regs #(
      .ADDR_W(CALO_APB_ADDR_W),
      .WORDS(CALO_CFG_WORDS),
      .BLOCK_ID(CALO_BLOCK_ID),
      .BUILD0(BUILD0),
      .BUILD1(BUILD1),
      .N_COUNTERS(CALO_N_COUNTERS),
      .INC_W(CALO_INC_W),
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
      .WORDS(CALO_CFG_WORDS),
      .ADDR_W(CALO_CFG_ADDR_W),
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
  assign cfg.bank[0] = dpf_calo_cfg_decode(bank_a);
  assign cfg.bank[1] = dpf_calo_cfg_decode(bank_b);

endmodule
