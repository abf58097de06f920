// Weighted sums and fitted point of the fit solve, stages 1 to 7.
// The four weighted sums of the six layers go through a registered adder tree, and the last stage places the
// fitted point (x_fit, phi_fit) in the Hough plane from the cell centre carried alongside.
module dpf_tf_fit_sums
  import dpf_tf_pkg::*;
(
    input logic clk,

    // Stage 1
    input logic [N_WEIGHTS-1:0][FIT_W-1:0] weight,
    input logic signed [FIT_W-1:0] rr[N_LAYERS],
    input logic signed [STUB_Z_W-1:0] z[N_LAYERS],
    input logic signed [X_CENTRE_W-1:0] x_prod,
    input logic signed [PHI_CENTRE_W-1:0] phi_centre,

    // Stage 7
    output logic signed [FIT_W-1:0] dx,
    output logic signed [FIT_W-1:0] dphi,
    output logic signed [FIT_W-1:0] z0,
    output logic signed [FIT_W-1:0] t,
    output logic signed [X_FIT_W-1:0] x_fit,
    output logic signed [PHI_FIT_W-1:0] phi_fit
);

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

  logic signed [PHI_CENTRE_W-1:0] phi_centre_q[2:6];
  logic signed [X_CENTRE_W-1:0] x_centre_q[2:6];

  logic signed [PROD_W-1:0] prod_q[N_SUMS][N_LAYERS];
  logic signed [SUM_W-1:0] pair_q[N_SUMS][3];
  logic signed [SUM_W-1:0] part_q[N_SUMS][2];
  logic signed [SUM_W-1:0] total_q[N_SUMS];
  logic signed [FIT_W-1:0] param_q[N_SUMS];

  // Products
  always_ff @(posedge clk) begin
    for (int l = 0; l < N_LAYERS; l++) begin
      prod_q[0][l] <= $signed(weight[l]) * rr[l];
      prod_q[1][l] <= $signed(weight[N_LAYERS+l]) * rr[l];
      prod_q[2][l] <= $signed(weight[2*N_LAYERS+l]) * z[l];
      prod_q[3][l] <= $signed(weight[3*N_LAYERS+l]) * z[l];
    end
    x_centre_q[2]   <= x_prod >>> 1;
    phi_centre_q[2] <= phi_centre;
    for (int k = 3; k <= 6; k++) begin
      x_centre_q[k]   <= x_centre_q[k-1];
      phi_centre_q[k] <= phi_centre_q[k-1];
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
