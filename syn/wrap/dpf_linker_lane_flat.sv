// Flat-ported dpf_linker_lane for layout
module dpf_linker_lane_flat
  import dpf_pkg::*;
#(
    parameter int unsigned N_TRK = 24,
    parameter int unsigned N_HAD = 16,
    parameter int unsigned N_EM = 12,
    parameter int unsigned N_MU = 4,
    localparam int unsigned N_CAND = N_TRK + N_HAD + N_EM + N_MU
) (
    input logic clk,
    input logic rst,

    input logic [1:0][CONE_W-1:0] cfg_cone_had,
    input logic [1:0][CONE_W-1:0] cfg_cone_em,
    input logic [1:0][CONE_W-1:0] cfg_cone_mu,
    input logic [1:0][RES_ENTRIES-1:0][15:0] cfg_res_had,
    input logic [1:0][RES_ENTRIES-1:0][15:0] cfg_res_em,

    input logic in_valid,
    input logic in_last,
    input logic [REGION_W-1:0] in_region,
    input dpf_tag_t in_tag,
    input logic [COUNT_W-1:0] in_trunc,
    input dpf_robj_t [N_TRK-1:0] in_trk,
    input dpf_robj_t [N_HAD-1:0] in_had,
    input dpf_robj_t [N_EM-1:0] in_em,
    input dpf_robj_t [N_MU-1:0] in_mu,

    output logic out_valid,
    output logic out_last,
    output logic [REGION_W-1:0] out_region,
    output dpf_tag_t out_tag,
    output logic [COUNT_W-1:0] out_trunc,
    output dpf_cand_t [N_CAND-1:0] out_cand
);

  dpf_cfg_t cfg_bank[2];
  dpf_robj_t trk[N_TRK];
  dpf_robj_t had[N_HAD];
  dpf_robj_t em[N_EM];
  dpf_robj_t mu[N_MU];
  dpf_cand_t cand[N_CAND];

  // Only the fields the lane reads are driven, so the rest of both banks is not brought out as ports
  for (genvar b = 0; b < 2; b++) begin : gen_bank
    always_comb begin
      cfg_bank[b] = '0;
      cfg_bank[b].cone_had = cfg_cone_had[b];
      cfg_bank[b].cone_em = cfg_cone_em[b];
      cfg_bank[b].cone_mu = cfg_cone_mu[b];
      cfg_bank[b].res_had = cfg_res_had[b];
      cfg_bank[b].res_em = cfg_res_em[b];
    end
  end

  for (genvar i = 0; i < N_TRK; i++) begin : gen_trk
    assign trk[i] = in_trk[i];
  end
  for (genvar i = 0; i < N_HAD; i++) begin : gen_had
    assign had[i] = in_had[i];
  end
  for (genvar i = 0; i < N_EM; i++) begin : gen_em
    assign em[i] = in_em[i];
  end
  for (genvar i = 0; i < N_MU; i++) begin : gen_mu
    assign mu[i] = in_mu[i];
  end
  for (genvar i = 0; i < N_CAND; i++) begin : gen_cand
    assign out_cand[i] = cand[i];
  end

  dpf_linker_lane #(
      .N_TRK(N_TRK),
      .N_HAD(N_HAD),
      .N_EM (N_EM),
      .N_MU (N_MU)
  ) u_lane (
      .clk(clk),
      .rst(rst),
      .cfg_bank(cfg_bank),
      .in_valid(in_valid),
      .in_last(in_last),
      .in_region(in_region),
      .in_tag(in_tag),
      .in_trunc(in_trunc),
      .in_trk(trk),
      .in_had(had),
      .in_em(em),
      .in_mu(mu),
      .out_valid(out_valid),
      .out_last(out_last),
      .out_region(out_region),
      .out_tag(out_tag),
      .out_trunc(out_trunc),
      .out_cand(cand)
  );

endmodule
