// Configuration and control of Dahlia-PF
//
// Software fills the shadow bank over APB and commits it, and the commit engine copies it into the inactive live bank
// and flips the active bank at the next orbit boundary when the CRC matches. The flip is registered at the end of the
// cycle before the boundary slot start, so the event starting at the boundary is the first one to take the new bank
// and epoch. Both live banks are plain registers that the datapath reads in parallel.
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

  dpf_commit_phase_e phase;
  logic active_bank;
  logic [EPOCH_W-1:0] epoch;
  logic rejected;
  logic [31:0] last_crc;
  logic commit_applied;
  logic commit_rejected;
  logic commit_start;
  dpf_cfg_t shadow;
  logic [31:0] expected_crc;
  logic [CFG_ADDR_W-1:0] live_index;
  logic [31:0] live_word;
  dpf_cfg_t bank_a;
  dpf_cfg_t bank_b;

  dpf_apb_regs #(
      .N_REGIONS(N_REGIONS),
      .N_TRK(N_TRK),
      .N_HAD(N_HAD),
      .N_EM(N_EM),
      .N_MU(N_MU),
      .ORBIT_BX(ORBIT_BX)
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
      .marker_err(tim.marker_err),
      .event_done(stat.event_done),
      .event_link_flags(stat.tag.link_flags),
      .event_timing_err(stat.tag.timing_err),
      .event_causes(stat.causes),
      .phase(phase),
      .active_bank(active_bank),
      .epoch(epoch),
      .rejected(rejected),
      .last_crc(last_crc),
      .commit_applied(commit_applied),
      .commit_rejected(commit_rejected),
      .commit_start(commit_start),
      .shadow(shadow),
      .expected_crc(expected_crc),
      .live_index(live_index),
      .live_word(live_word)
  );

  dpf_commit_engine #(
      .N_REGIONS(N_REGIONS)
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

  assign cfg.bank[0] = bank_a;
  assign cfg.bank[1] = bank_b;
  assign cfg.active_bank = active_bank;
  assign cfg.epoch = epoch;

endmodule
