// Flat-ported dpf_tf_fit_residual for layout
module dpf_tf_fit_residual_flat
  import dpf_tf_pkg::*;
#(
    parameter int unsigned N_QPT = 16,
    parameter int unsigned N_PHI = 32
) (
    input logic clk,

    input logic [1:0][15:0] cfg_kr,
    input logic [1:0][STUB_R_W-1:0] cfg_r_t,
    input logic [1:0][15:0] cfg_x_step,

    input logic bank,
    input logic [CAND_COLUMN_W-1:0] column,
    input logic [CAND_ROW_W-1:0] row,
    input logic [N_LAYERS-1:0][HIT_W-1:0] hits,
    input dpf_tf_stub_t [N_LAYERS-1:0][IDS_PER_CELL-1:0] stub,

    output logic [N_LAYERS-1:0][FIT_W-1:0] rr,
    output logic [N_LAYERS-1:0][FIT_W-1:0] g,
    output logic [N_LAYERS-1:0][STUB_Z_W-1:0] z,
    output logic [N_LAYERS-1:0][STUB_R_W-1:0] r
);

  dpf_tf_cfg_t cfg_bank[2];
  logic signed [FIT_W-1:0] rr_array[N_LAYERS];
  logic signed [FIT_W-1:0] g_array[N_LAYERS];
  logic signed [STUB_Z_W-1:0] z_array[N_LAYERS];
  logic [STUB_R_W-1:0] r_array[N_LAYERS];

  // Only the fields the stage reads are driven, so the rest of both banks is not brought out as ports
  for (genvar b = 0; b < 2; b++) begin : gen_bank
    assign cfg_bank[b].kr = cfg_kr[b];
    assign cfg_bank[b].r_t = cfg_r_t[b];
    assign cfg_bank[b].x_step = cfg_x_step[b];
  end

  for (genvar l = 0; l < N_LAYERS; l++) begin : gen_layer
    assign rr[l] = rr_array[l];
    assign g[l]  = g_array[l];
    assign z[l]  = z_array[l];
    assign r[l]  = r_array[l];
  end

  dpf_tf_fit_residual #(
      .N_QPT(N_QPT),
      .N_PHI(N_PHI)
  ) u_residual (
      .clk(clk),
      .cfg_bank(cfg_bank),
      .bank(bank),
      .column(column),
      .row(row),
      .hits(hits),
      .stub(stub),
      .rr(rr_array),
      .g(g_array),
      .z(z_array),
      .r(r_array)
  );

endmodule
