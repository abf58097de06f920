// Flat-ported dpf_tf_fit_chi2 for layout
module dpf_tf_fit_chi2_flat
  import dpf_tf_pkg::*;
#(
    parameter int unsigned N_QPT = 16,
    parameter int unsigned N_PHI = 32
) (
    input logic clk,

    input logic [1:0][15:0] cfg_x_step,
    input logic [1:0] cfg_dup_enable,
    input logic [1:0][CHI2_W-1:0] cfg_chi2_cut,
    input logic [1:0][15:0] cfg_z0_max,
    input logic [1:0][N_LAYERS-1:0][SHIFT_W-1:0] cfg_e_shift,
    input logic [1:0][N_LAYERS-1:0][SHIFT_W-1:0] cfg_f_shift,

    input logic bank,
    input logic [CAND_COLUMN_W-1:0] column,
    input logic [CAND_ROW_W-1:0] row,
    input logic [N_LAYERS-1:0] pattern,
    input logic [N_LAYERS-1:0][FIT_W-1:0] rr,
    input logic [N_LAYERS-1:0][FIT_W-1:0] g,
    input logic [N_LAYERS-1:0][STUB_Z_W-1:0] z,
    input logic [N_LAYERS-1:0][STUB_R_W-1:0] r,
    input logic [FIT_W-1:0] dx,
    input logic [FIT_W-1:0] dphi,
    input logic [FIT_W-1:0] z0,
    input logic [FIT_W-1:0] t,
    input logic [X_FIT_W-1:0] x_fit,
    input logic [PHI_FIT_W-1:0] phi_fit,

    output logic kept,
    output logic rejected,
    output logic duplicate,
    output logic [1:0] qc
);

  dpf_tf_cfg_t cfg_bank[2];
  logic signed [FIT_W-1:0] rr_array[N_LAYERS];
  logic signed [FIT_W-1:0] g_array[N_LAYERS];
  logic signed [STUB_Z_W-1:0] z_array[N_LAYERS];
  logic [STUB_R_W-1:0] r_array[N_LAYERS];

  // Only the fields the stage reads are driven, so the rest of both banks is not brought out as ports
  for (genvar b = 0; b < 2; b++) begin : gen_bank
    assign cfg_bank[b].x_step = cfg_x_step[b];
    assign cfg_bank[b].dup_enable = cfg_dup_enable[b];
    assign cfg_bank[b].chi2_cut = cfg_chi2_cut[b];
    assign cfg_bank[b].z0_max = cfg_z0_max[b];
    assign cfg_bank[b].e_shift = cfg_e_shift[b];
    assign cfg_bank[b].f_shift = cfg_f_shift[b];
  end

  for (genvar l = 0; l < N_LAYERS; l++) begin : gen_layer
    assign rr_array[l] = rr[l];
    assign g_array[l]  = g[l];
    assign z_array[l]  = z[l];
    assign r_array[l]  = r[l];
  end

  dpf_tf_fit_chi2 #(
      .N_QPT(N_QPT),
      .N_PHI(N_PHI)
  ) u_chi2 (
      .clk(clk),
      .cfg_bank(cfg_bank),
      .bank(bank),
      .column(column),
      .row(row),
      .pattern(pattern),
      .rr(rr_array),
      .g(g_array),
      .z(z_array),
      .r(r_array),
      .dx(dx),
      .dphi(dphi),
      .z0(z0),
      .t(t),
      .x_fit(x_fit),
      .phi_fit(phi_fit),
      .kept(kept),
      .rejected(rejected),
      .duplicate(duplicate),
      .qc(qc)
  );

endmodule
