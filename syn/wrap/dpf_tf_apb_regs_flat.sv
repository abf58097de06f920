// Flat-ported dpf_apb_regs for layout, with the parameters that dpf_tf_config gives it
module dpf_tf_apb_regs_flat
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

    input  logic                     psel,
    input  logic                     penable,
    input  logic                     pwrite,
    input  logic [TF_APB_ADDR_W-1:0] paddr,
    input  logic [             31:0] pwdata,
    input  logic [              3:0] pstrb,
    output logic [             31:0] prdata,
    output logic                     pready,
    output logic                     pslverr,
    output logic                     irq,

    input logic locked,
    input logic id_learned,
    input logic [IRQ_W-1:0] irq_set,
    input logic [TF_N_COUNTERS-1:0][TF_INC_W-1:0] counter_increment,

    input logic [1:0] phase,
    input logic active_bank,
    input logic [EPOCH_W-1:0] epoch,
    input logic rejected,
    input logic [31:0] last_crc,
    output logic commit_start,
    output logic [TF_CFG_WORDS-1:0][31:0] shadow,
    output logic [31:0] expected_crc,

    output logic [TF_CFG_ADDR_W-1:0] live_index,
    input  logic [             31:0] live_word
);

  localparam logic [31:0] BUILD0 = {8'd0, 8'(N_STUBS), 8'(N_PHI), 8'(N_QPT)};
  localparam logic [31:0] BUILD1 = {4'd0, 12'(ORBIT_BX), 8'd0, 8'(LANE_TRACKS)};

  dpf_apb_regs #(
      .ADDR_W(TF_APB_ADDR_W),
      .WORDS(TF_CFG_WORDS),
      .BLOCK_ID(TF_BLOCK_ID),
      .BUILD0(BUILD0),
      .BUILD1(BUILD1),
      .N_COUNTERS(TF_N_COUNTERS),
      .INC_W(TF_INC_W),
      .DEFAULTS(dpf_tf_cfg_defaults(N_QPT)),
      .MASKS(dpf_tf_cfg_masks())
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
