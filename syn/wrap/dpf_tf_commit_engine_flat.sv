// dpf_commit_engine for layout, with the parameters that dpf_tf_config gives it
module dpf_tf_commit_engine_flat
  import dpf_base_pkg::*;
  import dpf_tf_pkg::*;
#(
    parameter int unsigned N_QPT = 16
) (
    input logic clk,
    input logic rst_core,
    input logic rst_apb,

    input logic commit_start,
    input logic [TF_CFG_WORDS-1:0][31:0] shadow,
    input logic [31:0] expected_crc,

    input logic slot_start,
    input logic orbit_pre,
    input logic event_done,
    input logic event_bank,

    input  logic [TF_CFG_ADDR_W-1:0] live_index,
    output logic [             31:0] live_word,

    output logic [1:0] phase,
    output logic active_bank,
    output logic [EPOCH_W-1:0] epoch,
    output logic rejected,
    output logic [31:0] last_crc,
    output logic commit_applied,
    output logic commit_rejected,

    output logic [TF_CFG_WORDS-1:0][31:0] bank_a,
    output logic [TF_CFG_WORDS-1:0][31:0] bank_b
);

  dpf_commit_phase_e phase_value;

  assign phase = phase_value;

  dpf_commit_engine #(
      .WORDS(TF_CFG_WORDS),
      .ADDR_W(TF_CFG_ADDR_W),
      .DEFAULTS(dpf_tf_cfg_defaults(N_QPT)),
      .MASKS(dpf_tf_cfg_masks())
  ) u_engine (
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
      .phase(phase_value),
      .active_bank(active_bank),
      .epoch(epoch),
      .rejected(rejected),
      .last_crc(last_crc),
      .commit_applied(commit_applied),
      .commit_rejected(commit_rejected),
      .bank_a(bank_a),
      .bank_b(bank_b)
  );

endmodule
