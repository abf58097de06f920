// Configuration and control of Dahlia-PF
//
// Software fills the shadow bank over APB and commits it, and the commit engine copies it into the inactive live bank
// and flips the active bank at the next orbit boundary when the CRC matches. The flip is registered at the end of the
// cycle before the boundary slot start, so the event starting at the boundary is the first one to take the new bank
// and epoch. Both live banks are plain registers that the datapath reads in parallel. The register file and the
// engine are the common units, and this module gives them the Dahlia-PF word layout, counters and interrupt sources.
module dpf_config
  import dpf_pkg::*;
#(
    parameter int unsigned N_REGIONS = 6,
    parameter int unsigned N_TRK = 24,
    parameter int unsigned N_HAD = 16,
    parameter int unsigned N_EM = 12,
    parameter int unsigned N_MU = 4,
    parameter int unsigned ORBIT_BX = 3564
) (
    input logic clk,
    input logic rst_core,
    input logic rst_apb,

    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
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
    dpf_stat_if.sink   stat,
    dpf_cfg_if.source  cfg
);

  function automatic int unsigned counter_slot(input logic [APB_ADDR_W-1:0] address);
    logic [APB_ADDR_W-1:0] slot;
    slot = (address - APB_ADDR_W'(REG_CNT_EVENTS)) >> 2;
    return 32'(slot);
  endfunction

  localparam logic [31:0] BUILD0 = {8'(N_MU), 8'(N_EM), 8'(N_HAD), 8'(N_TRK)};
  localparam logic [31:0] BUILD1 = {4'd0, 12'(ORBIT_BX), 8'(N_OUT), 8'(N_REGIONS)};
  localparam logic [CFG_WORDS-1:0][31:0] CFG_DEFAULTS = dpf_cfg_words(dpf_cfg_default(N_REGIONS));
  localparam logic [CFG_WORDS-1:0][31:0] CFG_MASKS = dpf_cfg_masks();

  // Counters, one per word from 0x040
  localparam int unsigned N_COUNTERS = counter_slot(REG_CNT_BOUNDARY) + 1;
  localparam int unsigned CNT_EVENTS = counter_slot(REG_CNT_EVENTS);
  localparam int unsigned CNT_DROPS = counter_slot(REG_CNT_DROPS);
  localparam int unsigned CNT_OUTSIDE = counter_slot(REG_CNT_OUTSIDE);
  localparam int unsigned CNT_REGZ_TRUNC = counter_slot(REG_CNT_REGZ_TRUNC);
  localparam int unsigned CNT_REGION_TRUNC = counter_slot(REG_CNT_REGION_TRUNC);
  localparam int unsigned CNT_SECTOR_TRUNC = counter_slot(REG_CNT_SECTOR_TRUNC);
  localparam int unsigned CNT_PILEUP = counter_slot(REG_CNT_PILEUP);
  localparam int unsigned CNT_TIMING = counter_slot(REG_CNT_TIMING);
  localparam int unsigned CNT_APPLIED = counter_slot(REG_CNT_APPLIED);
  localparam int unsigned CNT_REJECTED = counter_slot(REG_CNT_REJECTED);
  localparam int unsigned CNT_LINK = counter_slot(REG_CNT_LINK_BASE);
  localparam int unsigned CNT_BOUNDARY = counter_slot(REG_CNT_BOUNDARY);

  dpf_commit_phase_e phase;
  logic active_bank;
  logic [EPOCH_W-1:0] epoch;
  logic rejected;
  logic [31:0] last_crc;
  logic commit_applied;
  logic commit_rejected;
  logic commit_start;
  logic [CFG_WORDS-1:0][31:0] shadow;
  logic [31:0] expected_crc;
  logic [CFG_ADDR_W-1:0] live_index;
  logic [31:0] live_word;
  logic [CFG_WORDS-1:0][31:0] bank_a;
  logic [CFG_WORDS-1:0][31:0] bank_b;
  logic [IRQ_W-1:0] irq_set;
  logic [N_COUNTERS-1:0][COUNT_W-1:0] counter_increment;

  // Interrupt sources
  always_comb begin
    irq_set = '0;
    irq_set[IRQ_APPLIED] = commit_applied;
    irq_set[IRQ_REJECTED] = commit_rejected;
    irq_set[IRQ_LINK] = stat.event_done && (stat.tag.link_flags != '0);
    irq_set[IRQ_TIMING] = stat.event_done && stat.tag.timing_err;
  end

  // Counter increments
  always_comb begin
    counter_increment = '0;
    if (stat.event_done) begin
      counter_increment[CNT_EVENTS] = COUNT_W'(1);
      counter_increment[CNT_DROPS] = stat.causes.drops;
      counter_increment[CNT_OUTSIDE] = stat.causes.outside;
      counter_increment[CNT_REGZ_TRUNC] = stat.causes.regz_trunc;
      counter_increment[CNT_REGION_TRUNC] = stat.causes.region_trunc;
      counter_increment[CNT_SECTOR_TRUNC] = stat.causes.sector_trunc;
      counter_increment[CNT_PILEUP] = stat.causes.pileup;
      counter_increment[CNT_BOUNDARY] = stat.causes.boundary;
      for (int unsigned l = 0; l < N_LINKS; l++) begin
        counter_increment[CNT_LINK+l] = COUNT_W'(stat.tag.link_flags[3*l+:3] != 3'd0);
      end
    end
    counter_increment[CNT_TIMING]   = COUNT_W'(tim.marker_err);
    counter_increment[CNT_APPLIED]  = COUNT_W'(commit_applied);
    counter_increment[CNT_REJECTED] = COUNT_W'(commit_rejected);
  end

  dpf_apb_regs #(
      .ADDR_W(APB_ADDR_W),
      .WORDS(CFG_WORDS),
      .BLOCK_ID(BLOCK_ID),
      .BUILD0(BUILD0),
      .BUILD1(BUILD1),
      .N_COUNTERS(N_COUNTERS),
      .INC_W(COUNT_W),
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
      .id_learned(stat.id_learned),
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
      .WORDS(CFG_WORDS),
      .ADDR_W(CFG_ADDR_W),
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
      .event_done(stat.event_done),
      .event_bank(stat.tag.bank),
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
  assign cfg.bank[0] = dpf_cfg_decode(bank_a);
  assign cfg.bank[1] = dpf_cfg_decode(bank_b);
  assign cfg.active_bank = active_bank;
  assign cfg.epoch = epoch;

endmodule
