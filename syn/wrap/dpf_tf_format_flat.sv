// Flat-ported dpf_tf_format for layout
module dpf_tf_format_flat
  import dpf_base_pkg::*;
  import dpf_tf_pkg::*;
#(
    parameter int unsigned QC_STAGE = 10
) (
    input logic clk,

    input logic [1:0][15:0] cfg_kr,
    input logic [1:0][STUB_R_W-1:0] cfg_r_t,
    input logic [1:0][PHI_W-1:0] cfg_sector_phi,

    input logic bank,
    input logic [N_LAYERS-1:0] pattern,
    input logic [FIT_W-1:0] z0,
    input logic [FIT_W-1:0] t,
    input logic [X_FIT_W-1:0] x_fit,
    input logic [PHI_FIT_W-1:0] phi_fit,
    input logic [1:0] qc,

    output logic [63:0] word
);

  dpf_tf_cfg_t cfg_bank[2];

  // Only the fields the stage reads are driven, so the rest of both banks is not brought out as ports
  for (genvar b = 0; b < 2; b++) begin : gen_bank
    assign cfg_bank[b].kr = cfg_kr[b];
    assign cfg_bank[b].r_t = cfg_r_t[b];
    assign cfg_bank[b].sector_phi = cfg_sector_phi[b];
  end

  dpf_tf_format #(
      .QC_STAGE(QC_STAGE)
  ) u_format (
      .clk(clk),
      .cfg_bank(cfg_bank),
      .bank(bank),
      .pattern(pattern),
      .z0(z0),
      .t(t),
      .x_fit(x_fit),
      .phi_fit(phi_fit),
      .qc(qc),
      .word(word)
  );

endmodule
