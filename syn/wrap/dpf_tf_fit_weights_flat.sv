// Flat-ported dpf_tf_fit_weights for layout
module dpf_tf_fit_weights_flat
  import dpf_tf_pkg::*;
#(
    parameter int unsigned N_QPT = 16,
    parameter int unsigned N_PHI = 32
) (
    input logic clk,

    input logic [1:0][N_PATTERNS-1:0][N_WEIGHTS-1:0][FIT_W-1:0] cfg_weight,
    input logic [1:0][15:0] cfg_x_step,

    input logic bank,
    input logic [CAND_COLUMN_W-1:0] column,
    input logic [CAND_ROW_W-1:0] row,
    input logic [N_LAYERS-1:0] pattern,
    input logic [N_LAYERS-1:0][FIT_W-1:0] rr,
    input logic [N_LAYERS-1:0][STUB_Z_W-1:0] z,

    output logic [N_WEIGHTS-1:0][FIT_W-1:0] weight_q,
    output logic [N_LAYERS-1:0][FIT_W-1:0] rr_q,
    output logic [N_LAYERS-1:0][STUB_Z_W-1:0] z_q,
    output logic [X_CENTRE_W-1:0] x_prod_q,
    output logic [PHI_CENTRE_W-1:0] phi_centre_q
);

  dpf_tf_cfg_t cfg_bank[2];
  logic signed [FIT_W-1:0] rr_array[N_LAYERS];
  logic signed [STUB_Z_W-1:0] z_array[N_LAYERS];
  logic signed [FIT_W-1:0] rr_q_array[N_LAYERS];
  logic signed [STUB_Z_W-1:0] z_q_array[N_LAYERS];

  // Only the fields the stage reads are driven, so the rest of both banks is not brought out as ports
  for (genvar b = 0; b < 2; b++) begin : gen_bank
    assign cfg_bank[b].weight = cfg_weight[b];
    assign cfg_bank[b].x_step = cfg_x_step[b];
  end

  for (genvar l = 0; l < N_LAYERS; l++) begin : gen_layer
    assign rr_array[l] = rr[l];
    assign z_array[l]  = z[l];
    assign rr_q[l]     = rr_q_array[l];
    assign z_q[l]      = z_q_array[l];
  end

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
      .rr(rr_array),
      .z(z_array),
      .weight_q(weight_q),
      .rr_q(rr_q_array),
      .z_q(z_q_array),
      .x_prod_q(x_prod_q),
      .phi_centre_q(phi_centre_q)
  );

endmodule
