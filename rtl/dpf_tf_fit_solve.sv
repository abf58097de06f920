// Linearized r-phi and r-z fit of one candidate from the weights of its hit pattern, seven stages.
// The pattern picks 24 weights from the event's bank, the four weighted sums of the six layers go through a
// registered adder tree, and the last stage places the fitted point (x_fit, phi_fit) in the Hough plane.
// We build it as two modules split at the weight register, because the whole stage is too large to lay out in
// one piece. dpf_tf_fit_weights picks and registers the weights in stage 0 to 1, and dpf_tf_fit_sums holds the
// products, adder tree and fitted point of stages 1 to 7.
module dpf_tf_fit_solve
  import dpf_tf_pkg::*;
#(
    parameter int unsigned N_QPT = 16,
    parameter int unsigned N_PHI = 32
) (
    input logic clk,

    input dpf_tf_cfg_t cfg_bank[2],

    // Stage 0
    input logic bank,
    input logic [CAND_COLUMN_W-1:0] column,
    input logic [CAND_ROW_W-1:0] row,
    input logic [N_LAYERS-1:0] pattern,
    input logic signed [FIT_W-1:0] rr[N_LAYERS],
    input logic signed [STUB_Z_W-1:0] z[N_LAYERS],

    // Stage 7
    output logic signed [FIT_W-1:0] dx,
    output logic signed [FIT_W-1:0] dphi,
    output logic signed [FIT_W-1:0] z0,
    output logic signed [FIT_W-1:0] t,
    output logic signed [X_FIT_W-1:0] x_fit,
    output logic signed [PHI_FIT_W-1:0] phi_fit
);


  logic [N_WEIGHTS-1:0][FIT_W-1:0] weight_q;
  logic signed [FIT_W-1:0] rr_q[N_LAYERS];
  logic signed [STUB_Z_W-1:0] z_q[N_LAYERS];
  logic signed [X_CENTRE_W-1:0] x_prod_q;
  logic signed [PHI_CENTRE_W-1:0] phi_centre_q;

  // Weights of the pattern
  dpf_tf_fit_weights #(
      .N_QPT(N_QPT),
      .N_PHI(N_PHI)
  ) u_weights (
      .clk(clk),
      .cfg_bank(cfg_bank),
      .bank(bank),
      .column(column),
      .row(row),
      .pattern(pattern),
      .rr(rr),
      .z(z),
      .weight_q(weight_q),
      .rr_q(rr_q),
      .z_q(z_q),
      .x_prod_q(x_prod_q),
      .phi_centre_q(phi_centre_q)
  );

  // Sums and fitted point
  dpf_tf_fit_sums u_sums (
      .clk(clk),
      .weight(weight_q),
      .rr(rr_q),
      .z(z_q),
      .x_prod(x_prod_q),
      .phi_centre(phi_centre_q),
      .dx(dx),
      .dphi(dphi),
      .z0(z0),
      .t(t),
      .x_fit(x_fit),
      .phi_fit(phi_fit)
  );

endmodule
