// First stage of the fit solve, from the candidate to the registered weights of its hit pattern.
// The pattern picks 24 weights from the event's bank, and they leave in the next cycle with the layer inputs,
// the x_step product of the column and the phi centre of the row.
module dpf_tf_fit_weights
  import dpf_tf_pkg::*;
#(
    parameter int unsigned N_QPT = 16,
    parameter int unsigned N_PHI = 32
) (
    input logic clk,

    // Only x_step and the weights are read
    /* verilator lint_off UNUSEDSIGNAL */
    input dpf_tf_cfg_t cfg_bank[2],
    /* verilator lint_on UNUSEDSIGNAL */

    // Stage 0
    input logic bank,
    input logic [CAND_COLUMN_W-1:0] column,
    input logic [CAND_ROW_W-1:0] row,
    input logic [N_LAYERS-1:0] pattern,
    input logic signed [FIT_W-1:0] rr[N_LAYERS],
    input logic signed [STUB_Z_W-1:0] z[N_LAYERS],

    // Stage 1
    output logic [N_WEIGHTS-1:0][FIT_W-1:0] weight_q,
    output logic signed [FIT_W-1:0] rr_q[N_LAYERS],
    output logic signed [STUB_Z_W-1:0] z_q[N_LAYERS],
    output logic signed [X_CENTRE_W-1:0] x_prod_q,
    output logic signed [PHI_CENTRE_W-1:0] phi_centre_q
);

  localparam int unsigned RS = 16384 / N_PHI;

  logic [4:0] index;
  logic signed [COLUMN_OFFSET_W-1:0] col_term;
  logic signed [PHI_CENTRE_W-1:0] phi_centre;

  // Pattern index and cell centre
  assign index = dpf_tf_pattern_index(pattern);
  assign col_term = $signed({1'b0, column, 1'b0}) - COLUMN_OFFSET_W'(N_QPT - 1);
  assign phi_centre = $signed(
      PHI_CENTRE_W'(row) * PHI_CENTRE_W'(RS)
  ) + $signed(
      PHI_CENTRE_W'(RS / 2)
  ) - $signed(
      PHI_CENTRE_W'(PHI_HALF)
  );

  always_ff @(posedge clk) begin
    weight_q <= index < 5'(N_PATTERNS) ? cfg_bank[bank].weight[index] : '0;
    rr_q <= rr;
    z_q <= z;
    x_prod_q <= col_term * $signed({1'b0, cfg_bank[bank].x_step});
    phi_centre_q <= phi_centre;
  end

endmodule
