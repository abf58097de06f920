// Chi-squared of one fitted candidate, its chi2 and z0 cuts and the duplicate test, ten stages.
// The post-fit residuals e and f of the layers in the pattern are squared, shifted and clamped, and a registered
// adder tree sums the twelve terms. The duplicate test runs alongside and places the fitted point in its own cell.
module dpf_tf_fit_chi2
  import dpf_tf_pkg::*;
#(
    parameter int unsigned N_QPT = 16,
    parameter int unsigned N_PHI = 32
) (
    input logic clk,

    // Only the shifts, cuts, x_step and dup_enable are read
    /* verilator lint_off UNUSEDSIGNAL */
    input dpf_tf_cfg_t cfg_bank[2],
    /* verilator lint_on UNUSEDSIGNAL */

    // Stage 0
    input logic bank,
    input logic [CAND_COLUMN_W-1:0] column,
    input logic [CAND_ROW_W-1:0] row,
    input logic [N_LAYERS-1:0] pattern,
    input logic signed [FIT_W-1:0] rr[N_LAYERS],
    input logic signed [FIT_W-1:0] g[N_LAYERS],
    input logic signed [STUB_Z_W-1:0] z[N_LAYERS],
    input logic [STUB_R_W-1:0] r[N_LAYERS],
    input logic signed [FIT_W-1:0] dx,
    input logic signed [FIT_W-1:0] dphi,
    input logic signed [FIT_W-1:0] z0,
    input logic signed [FIT_W-1:0] t,
    input logic signed [X_FIT_W-1:0] x_fit,
    input logic signed [PHI_FIT_W-1:0] phi_fit,

    // Stage 10
    output logic kept,
    output logic rejected,
    output logic duplicate,
    output logic [1:0] qc
);

  localparam int unsigned HALF = N_QPT / 2;
  localparam int unsigned RS = 16384 / N_PHI;
  localparam int unsigned LAST = 9;
  localparam int unsigned PROD_E_W = 2 * FIT_W;
  localparam int unsigned PROD_F_W = STUB_R_W + 1 + FIT_W;
  localparam int unsigned BASE_W = FIT_W + 2;
  localparam int unsigned RAW_W = BASE_W + 4;
  localparam int unsigned SQUARE_W = 2 * FIT_W - 1;
  localparam int unsigned TERM_W = 20;
  localparam int unsigned X_EDGE_W = X_FIT_W + 2;
  localparam int unsigned N_TERMS = 2 * N_LAYERS;

  function automatic logic signed [FIT_W-1:0] sat16(input logic signed [RAW_W-1:0] value);
    if (value > RAW_W'(32767)) return 16'sh7fff;
    if (value < -RAW_W'(32768)) return 16'sh8000;
    return value[FIT_W-1:0];
  endfunction

  function automatic logic [TERM_W-1:0] clamp_term(input logic [SQUARE_W-1:0] square, input logic [SHIFT_W-1:0] shift);
    logic [SQUARE_W-1:0] shifted;
    shifted = square >> shift;
    return shifted > SQUARE_W'(CHI2_TERM_MAX) ? TERM_W'(CHI2_TERM_MAX) : shifted[TERM_W-1:0];
  endfunction

  logic [LAST:1] bank_q;
  logic [N_LAYERS-1:0] pattern_q[1:4];
  logic signed [COLUMN_OFFSET_W-1:0] col_offset;
  logic signed [PHI_FIT_W-1:0] phi_lo;
  logic signed [PHI_FIT_W-1:0] phi_hi;

  logic signed [PROD_E_W-1:0] prod_e_q[N_LAYERS];
  logic signed [PROD_F_W-1:0] prod_f_q[N_LAYERS];
  logic signed [BASE_W-1:0] base_e_q[N_LAYERS];
  logic signed [BASE_W-1:0] base_f_q[N_LAYERS];
  logic signed [RAW_W-1:0] raw_e_q[N_LAYERS];
  logic signed [RAW_W-1:0] raw_f_q[N_LAYERS];
  logic signed [FIT_W-1:0] e_q[N_LAYERS];
  logic signed [FIT_W-1:0] f_q[N_LAYERS];
  logic signed [PROD_E_W-1:0] square_e_q[N_LAYERS];
  logic signed [PROD_E_W-1:0] square_f_q[N_LAYERS];
  logic [TERM_W-1:0] term_q[N_TERMS];
  logic [CHI2_W-1:0] sum6_q[6];
  logic [CHI2_W-1:0] sum3_q[3];
  logic [CHI2_W-1:0] sum2_q[2];
  logic [CHI2_W-1:0] chi2_q;

  logic signed [X_EDGE_W-1:0] x_lo_q;
  logic signed [X_EDGE_W-1:0] x_hi_q;
  logic signed [X_FIT_W-1:0] x_fit_q[1:2];
  logic signed [PHI_FIT_W-1:0] phi_fit_q;
  logic signed [PHI_FIT_W-1:0] phi_lo_q;
  logic signed [PHI_FIT_W-1:0] phi_hi_q;
  logic [FIT_W:0] z0_mag_q;
  logic x_above_lo_q;
  logic phi_inside_q;
  logic z0_out_q[2:LAST];
  logic inside_q[3:LAST];
  logic cut;
  logic dup;

  // Cell edges
  assign col_offset = $signed({2'b0, column}) - COLUMN_OFFSET_W'(HALF);
  assign phi_lo = $signed(PHI_FIT_W'(row) * PHI_FIT_W'(RS) - PHI_FIT_W'(PHI_HALF)) <<< 4;
  assign phi_hi = $signed((PHI_FIT_W'(row) + PHI_FIT_W'(1)) * PHI_FIT_W'(RS) - PHI_FIT_W'(PHI_HALF)) <<< 4;

  always_ff @(posedge clk) begin
    bank_q <= {bank_q[LAST-1:1], bank};
    pattern_q[1] <= pattern;
    for (int k = 2; k <= 4; k++) begin
      pattern_q[k] <= pattern_q[k-1];
    end
  end

  // Products and offsets of the post-fit residuals
  always_ff @(posedge clk) begin
    for (int l = 0; l < N_LAYERS; l++) begin
      prod_e_q[l] <= g[l] * dx;
      prod_f_q[l] <= $signed({1'b0, r[l]}) * t;
      base_e_q[l] <= BASE_W'(rr[l]) - BASE_W'(dphi);
      base_f_q[l] <= (BASE_W'(z[l]) <<< 4) - BASE_W'(z0);
    end
  end

  // Post-fit residuals
  always_ff @(posedge clk) begin
    for (int l = 0; l < N_LAYERS; l++) begin
      raw_e_q[l] <= RAW_W'(base_e_q[l]) + RAW_W'(prod_e_q[l] >>> U_SHIFT);
      raw_f_q[l] <= RAW_W'(base_f_q[l]) - RAW_W'(prod_f_q[l] >>> RZ_SHIFT);
      e_q[l] <= sat16(raw_e_q[l]);
      f_q[l] <= sat16(raw_f_q[l]);
    end
  end

  // Squares
  always_ff @(posedge clk) begin
    for (int l = 0; l < N_LAYERS; l++) begin
      square_e_q[l] <= e_q[l] * e_q[l];
      square_f_q[l] <= f_q[l] * f_q[l];
    end
  end

  // Shifted and clamped terms of the layers in the pattern
  always_ff @(posedge clk) begin
    for (int l = 0; l < N_LAYERS; l++) begin
      term_q[2*l]   <= pattern_q[4][l] ? clamp_term(SQUARE_W'(square_e_q[l]), cfg_bank[bank_q[4]].e_shift[l]) : '0;
      term_q[2*l+1] <= pattern_q[4][l] ? clamp_term(SQUARE_W'(square_f_q[l]), cfg_bank[bank_q[4]].f_shift[l]) : '0;
    end
  end

  // Adder tree
  always_ff @(posedge clk) begin
    for (int j = 0; j < 6; j++) begin
      sum6_q[j] <= CHI2_W'(term_q[2*j]) + CHI2_W'(term_q[2*j+1]);
    end
    for (int j = 0; j < 3; j++) begin
      sum3_q[j] <= sum6_q[2*j] + sum6_q[2*j+1];
    end
    sum2_q[0] <= sum3_q[0] + sum3_q[1];
    sum2_q[1] <= sum3_q[2];
    chi2_q <= sum2_q[0] + sum2_q[1];
  end

  // Duplicate test and z0 cut
  always_ff @(posedge clk) begin
    x_lo_q <= col_offset * $signed({1'b0, cfg_bank[bank].x_step});
    x_fit_q[1] <= x_fit;
    x_fit_q[2] <= x_fit_q[1];
    phi_fit_q <= phi_fit;
    phi_lo_q <= phi_lo;
    phi_hi_q <= phi_hi;
    z0_mag_q <= z0 < 0 ? -(FIT_W + 1)'(z0) : (FIT_W + 1)'(z0);

    x_hi_q <= x_lo_q + X_EDGE_W'($signed({1'b0, cfg_bank[bank_q[1]].x_step}));
    x_above_lo_q <= X_EDGE_W'(x_fit_q[1]) >= x_lo_q;
    phi_inside_q <= phi_fit_q >= phi_lo_q && phi_fit_q < phi_hi_q;
    z0_out_q[2] <= z0_mag_q > {1'b0, cfg_bank[bank_q[1]].z0_max};

    inside_q[3] <= x_above_lo_q && X_EDGE_W'(x_fit_q[2]) < x_hi_q && phi_inside_q;

    for (int k = 3; k <= LAST; k++) begin
      z0_out_q[k] <= z0_out_q[k-1];
    end
    for (int k = 4; k <= LAST; k++) begin
      inside_q[k] <= inside_q[k-1];
    end
  end

  // Outcome
  assign cut = chi2_q > cfg_bank[bank_q[LAST]].chi2_cut || z0_out_q[LAST];
  assign dup = !cut && cfg_bank[bank_q[LAST]].dup_enable && !inside_q[LAST];

  always_ff @(posedge clk) begin
    rejected <= cut;
    duplicate <= dup;
    kept <= !cut && !dup;
    if (chi2_q <= cfg_bank[bank_q[LAST]].chi2_cut >> 3) qc <= 2'd3;
    else if (chi2_q <= cfg_bank[bank_q[LAST]].chi2_cut >> 2) qc <= 2'd2;
    else if (chi2_q <= cfg_bank[bank_q[LAST]].chi2_cut >> 1) qc <= 2'd1;
    else qc <= 2'd0;
  end

endmodule
