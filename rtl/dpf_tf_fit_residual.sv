// Phi residuals of a candidate's stubs to the centre line of its cell, and the stub kept on each layer, ten stages.
// Every stub gets its bending term g, its column-edge shift u and its residual rr, one multiply a stage. Of two
// stubs on a layer we keep the one with the smaller |rr| (id0 on a tie), and a layer without a hit gives zeros.
module dpf_tf_fit_residual
  import dpf_tf_pkg::*;
#(
    parameter int unsigned N_QPT = 16,
    parameter int unsigned N_PHI = 32
) (
    input logic clk,

    // Only kr, r_t and x_step are read
    /* verilator lint_off UNUSEDSIGNAL */
    input dpf_tf_cfg_t cfg_bank[2],
    /* verilator lint_on UNUSEDSIGNAL */

    // Stage 0
    input logic bank,
    input logic [CAND_COLUMN_W-1:0] column,
    input logic [CAND_ROW_W-1:0] row,
    input logic [N_LAYERS-1:0][HIT_W-1:0] hits,
    input dpf_tf_stub_t [N_LAYERS-1:0][IDS_PER_CELL-1:0] stub,

    // Stage 10
    output logic signed [FIT_W-1:0] rr[N_LAYERS],
    output logic signed [FIT_W-1:0] g[N_LAYERS],
    output logic signed [STUB_Z_W-1:0] z[N_LAYERS],
    output logic [STUB_R_W-1:0] r[N_LAYERS]
);

  localparam int unsigned RS = 16384 / N_PHI;
  localparam int unsigned LAST = 9;
  localparam int unsigned D_W = STUB_R_W + 1;
  localparam int unsigned DELTA_W = STUB_PHI_W + 2;
  localparam int unsigned PROD_G_W = 17 + D_W;
  localparam int unsigned PROD_U_W = FIT_W + 17;
  localparam int unsigned EDGE_W = COLUMN_OFFSET_W + FIT_W;
  localparam int unsigned RES_W = EDGE_W + 1;

  function automatic logic signed [FIT_W-1:0] sat16(input logic signed [39:0] value);
    if (value > 40'sd32767) return 16'sh7fff;
    if (value < -40'sd32768) return 16'sh8000;
    return value[FIT_W-1:0];
  endfunction

  logic [3:1] bank_q;
  logic signed [COLUMN_OFFSET_W-1:0] col_term;
  logic signed [COLUMN_OFFSET_W-1:0] col_term_q[1:5];
  logic [N_LAYERS-1:0][HIT_W-1:0] hits_q[1:LAST];
  logic signed [DELTA_W-1:0] phi_centre;

  // 2c - N_QPT + 1 and the phi of the cell centre
  assign col_term   = $signed({1'b0, column, 1'b0}) - COLUMN_OFFSET_W'(N_QPT - 1);
  assign phi_centre = $signed(DELTA_W'(row) * DELTA_W'(RS)) + $signed(DELTA_W'(RS / 2)) - $signed(DELTA_W'(PHI_HALF));

  // Candidate context
  always_ff @(posedge clk) begin
    bank_q <= {bank_q[2:1], bank};
    col_term_q[1] <= col_term;
    hits_q[1] <= hits;
    for (int k = 2; k <= 5; k++) begin
      col_term_q[k] <= col_term_q[k-1];
    end
    for (int k = 2; k <= LAST; k++) begin
      hits_q[k] <= hits_q[k-1];
    end
  end

  logic signed [FIT_W-1:0] rr_stub[N_LAYERS][IDS_PER_CELL];
  logic [FIT_W:0] mag_stub[N_LAYERS][IDS_PER_CELL];
  logic signed [FIT_W-1:0] g_stub[N_LAYERS][IDS_PER_CELL];
  logic signed [STUB_Z_W-1:0] z_stub[N_LAYERS][IDS_PER_CELL];
  logic [STUB_R_W-1:0] r_stub[N_LAYERS][IDS_PER_CELL];

  for (genvar l = 0; l < N_LAYERS; l++) begin : gen_layer
    for (genvar i = 0; i < IDS_PER_CELL; i++) begin : gen_stub
      logic signed [D_W-1:0] d_q;
      logic signed [DELTA_W-1:0] delta_q[1:6];
      logic signed [STUB_Z_W-1:0] z_q[1:LAST];
      logic [STUB_R_W-1:0] r_q[1:LAST];
      logic signed [PROD_G_W-1:0] prod_g_q;
      logic signed [FIT_W-1:0] g_q[3:LAST];
      logic signed [PROD_U_W-1:0] prod_u_q;
      logic signed [FIT_W-1:0] u_q;
      logic signed [EDGE_W-1:0] shift_q;
      logic signed [RES_W-1:0] res_q;
      logic signed [FIT_W-1:0] rr_q[8:LAST];
      logic [FIT_W:0] mag_q;

      // Radius offset and phi offset from the centre
      always_ff @(posedge clk) begin
        d_q <= $signed({1'b0, stub[l][i].r}) - $signed({1'b0, cfg_bank[bank].r_t});
        delta_q[1] <= DELTA_W'(stub[l][i].phi) - phi_centre;
        z_q[1] <= stub[l][i].z;
        r_q[1] <= stub[l][i].r;
        for (int k = 2; k <= 6; k++) begin
          delta_q[k] <= delta_q[k-1];
        end
        for (int k = 2; k <= LAST; k++) begin
          z_q[k] <= z_q[k-1];
          r_q[k] <= r_q[k-1];
        end
      end

      // Bending term g
      always_ff @(posedge clk) begin
        prod_g_q <= $signed({1'b0, cfg_bank[bank_q[1]].kr}) * d_q;
        g_q[3]   <= sat16(40'(prod_g_q >>> G_SHIFT));
        for (int k = 4; k <= LAST; k++) begin
          g_q[k] <= g_q[k-1];
        end
      end

      // Column-edge shift u
      always_ff @(posedge clk) begin
        prod_u_q <= g_q[3] * $signed({1'b0, cfg_bank[bank_q[3]].x_step});
        u_q <= sat16(40'(prod_u_q >>> U_SHIFT));
      end

      // Residual to the centre line
      always_ff @(posedge clk) begin
        shift_q <= col_term_q[5] * u_q;
        res_q   <= (RES_W'(delta_q[6]) <<< 4) + RES_W'(shift_q >>> 1);
        rr_q[8] <= sat16(40'(res_q));
        rr_q[9] <= rr_q[8];
        mag_q   <= rr_q[8] < 0 ? -(FIT_W + 1)'(rr_q[8]) : (FIT_W + 1)'(rr_q[8]);
      end

      assign rr_stub[l][i]  = rr_q[LAST];
      assign mag_stub[l][i] = mag_q;
      assign g_stub[l][i]   = g_q[LAST];
      assign z_stub[l][i]   = z_q[LAST];
      assign r_stub[l][i]   = r_q[LAST];
    end

    // Stub selection, id0 on a tie
    always_ff @(posedge clk) begin
      if (hits_q[LAST][l] == '0) begin
        rr[l] <= '0;
        g[l]  <= '0;
        z[l]  <= '0;
        r[l]  <= '0;
      end else if (hits_q[LAST][l] >= HIT_W'(2) && mag_stub[l][1] < mag_stub[l][0]) begin
        rr[l] <= rr_stub[l][1];
        g[l]  <= g_stub[l][1];
        z[l]  <= z_stub[l][1];
        r[l]  <= r_stub[l][1];
      end else begin
        rr[l] <= rr_stub[l][0];
        g[l]  <= g_stub[l][0];
        z[l]  <= z_stub[l][0];
        r[l]  <= r_stub[l][0];
      end
    end
  end

endmodule
