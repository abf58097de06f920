// Flat-ported dpf_apb_regs for layout, with the parameters that dpf_config gives it in the default build
module dpf_apb_regs_flat
  import dpf_pkg::*;
#(
    parameter int unsigned N_REGIONS = 6,
    parameter int unsigned N_TRK = 24,
    parameter int unsigned N_HAD = 16,
    parameter int unsigned N_EM = 12,
    parameter int unsigned N_MU = 4,
    parameter int unsigned ORBIT_BX = 3564,
    // As in dpf_config: one counter per word from REG_CNT_EVENTS to REG_CNT_BOUNDARY
    localparam int unsigned N_COUNTERS = 32'((REG_CNT_BOUNDARY - APB_ADDR_W'(REG_CNT_EVENTS)) >> 2) + 1
) (
    input logic clk,
    input logic rst_core,
    input logic rst_apb,

    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [          31:0] pwdata,
    input  logic [           3:0] pstrb,
    output logic [          31:0] prdata,
    output logic                  pready,
    output logic                  pslverr,
    output logic                  irq,

    input logic locked,
    input logic id_learned,
    input logic [IRQ_W-1:0] irq_set,
    input logic [N_COUNTERS-1:0][COUNT_W-1:0] counter_increment,

    input logic [1:0] phase,
    input logic active_bank,
    input logic [EPOCH_W-1:0] epoch,
    input logic rejected,
    input logic [31:0] last_crc,
    output logic commit_start,
    output logic [CFG_WORDS-1:0][31:0] shadow,
    output logic [31:0] expected_crc,

    output logic [CFG_ADDR_W-1:0] live_index,
    input  logic [          31:0] live_word
);

  localparam logic [31:0] BUILD0 = {8'(N_MU), 8'(N_EM), 8'(N_HAD), 8'(N_TRK)};
  localparam logic [31:0] BUILD1 = {4'd0, 12'(ORBIT_BX), 8'(N_OUT), 8'(N_REGIONS)};

  dpf_apb_regs #(
      .ADDR_W(APB_ADDR_W),
      .WORDS(CFG_WORDS),
      .BLOCK_ID(BLOCK_ID),
      .BUILD0(BUILD0),
      .BUILD1(BUILD1),
      .N_COUNTERS(N_COUNTERS),
      .INC_W(COUNT_W),
      .DEFAULTS(dpf_cfg_words(dpf_cfg_default(N_REGIONS))),
      .MASKS(dpf_cfg_masks())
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
      .locked(locked),
      .id_learned(id_learned),
      .irq_set(irq_set),
      .counter_increment(counter_increment),
      .phase(dpf_commit_phase_e'(phase)),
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

endmodule
