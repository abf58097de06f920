// Linearized r-phi and r-z fit of one candidate from the weights of its hit pattern, seven stages.
// The pattern picks 24 weights from the event's bank, the four weighted sums of the six layers go through a
// registered adder tree, and the last stage places the fitted point (x_fit, phi_fit) in the Hough plane.
module dpf_tf_fit_solve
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

    // Stage 7
    output logic signed [FIT_W-1:0] dx,
    output logic signed [FIT_W-1:0] dphi,
    output logic signed [FIT_W-1:0] z0,
    output logic signed [FIT_W-1:0] t,
    output logic signed [X_FIT_W-1:0] x_fit,
    output logic signed [PHI_FIT_W-1:0] phi_fit
);

  localparam int unsigned RS = 16384 / N_PHI;
  localparam int unsigned XC_W = COLUMN_OFFSET_W + 17;
  localparam int unsigned CENTRE_W = 16;
  localparam int unsigned PROD_W = 2 * FIT_W;
  localparam int unsigned SUM_W = PROD_W + 3;
  localparam int unsigned N_SUMS = 4;

  // Sum k uses weights 6k to 6k + 5, on rr for A and B and on z for C and D
  localparam int unsigned SUM_SHIFT[N_SUMS] = '{A_SHIFT, B_SHIFT, C_SHIFT, D_SHIFT};

  function automatic logic signed [FIT_W-1:0] sat16(input logic signed [SUM_W-1:0] value);
    if (value > SUM_W'(32767)) return 16'sh7fff;
    if (value < -SUM_W'(32768)) return 16'sh8000;
    return value[FIT_W-1:0];
  endfunction

  logic [4:0] index;
  logic signed [COLUMN_OFFSET_W-1:0] col_term;
  logic signed [CENTRE_W-1:0] phi_centre;

  logic [N_WEIGHTS-1:0][FIT_W-1:0] weight_q;
  logic signed [FIT_W-1:0] rr_q[N_LAYERS];
  logic signed [STUB_Z_W-1:0] z_q[N_LAYERS];
  logic signed [XC_W-1:0] x_prod_q;
  logic signed [CENTRE_W-1:0] phi_centre_q[1:6];
  logic signed [XC_W-1:0] x_centre_q[2:6];

  logic signed [PROD_W-1:0] prod_q[N_SUMS][N_LAYERS];
  logic signed [SUM_W-1:0] pair_q[N_SUMS][3];
  logic signed [SUM_W-1:0] part_q[N_SUMS][2];
  logic signed [SUM_W-1:0] total_q[N_SUMS];
  logic signed [FIT_W-1:0] param_q[N_SUMS];

  // Weights of the pattern
  assign index = dpf_tf_pattern_index(pattern);
  assign col_term = $signed({1'b0, column, 1'b0}) - COLUMN_OFFSET_W'(N_QPT - 1);
  assign phi_centre = $signed(
      CENTRE_W'(row) * CENTRE_W'(RS)
  ) + $signed(
      CENTRE_W'(RS / 2)
  ) - $signed(
      CENTRE_W'(PHI_HALF)
  );

  always_ff @(posedge clk) begin
    weight_q <= index < 5'(N_PATTERNS) ? cfg_bank[bank].weight[index] : '0;
    rr_q <= rr;
    z_q <= z;
    x_prod_q <= col_term * $signed({1'b0, cfg_bank[bank].x_step});
    phi_centre_q[1] <= phi_centre;
    for (int k = 2; k <= 6; k++) begin
      phi_centre_q[k] <= phi_centre_q[k-1];
    end
  end

  // Products
  always_ff @(posedge clk) begin
    for (int l = 0; l < N_LAYERS; l++) begin
      prod_q[0][l] <= $signed(weight_q[l]) * rr_q[l];
      prod_q[1][l] <= $signed(weight_q[N_LAYERS+l]) * rr_q[l];
      prod_q[2][l] <= $signed(weight_q[2*N_LAYERS+l]) * z_q[l];
      prod_q[3][l] <= $signed(weight_q[3*N_LAYERS+l]) * z_q[l];
    end
    x_centre_q[2] <= x_prod_q >>> 1;
    for (int k = 3; k <= 6; k++) begin
      x_centre_q[k] <= x_centre_q[k-1];
    end
  end

  // Adder tree
  always_ff @(posedge clk) begin
    for (int s = 0; s < N_SUMS; s++) begin
      for (int j = 0; j < 3; j++) begin
        pair_q[s][j] <= SUM_W'(prod_q[s][2*j]) + SUM_W'(prod_q[s][2*j+1]);
      end
      part_q[s][0] <= pair_q[s][0] + pair_q[s][1];
      part_q[s][1] <= pair_q[s][2];
      total_q[s]   <= part_q[s][0] + part_q[s][1];
      param_q[s]   <= sat16(total_q[s] >>> SUM_SHIFT[s]);
    end
  end

  // Fitted point
  always_ff @(posedge clk) begin
    dx <= param_q[0];
    dphi <= param_q[1];
    z0 <= param_q[2];
    t <= param_q[3];
    x_fit <= X_FIT_W'(x_centre_q[6]) + X_FIT_W'(param_q[0]);
    phi_fit <= (PHI_FIT_W'(phi_centre_q[6]) <<< 4) + PHI_FIT_W'(param_q[1]);
  end

endmodule
