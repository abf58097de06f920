// Flat-ported dpf_puppi_lane for layout
module dpf_puppi_lane_flat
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

    input logic [1:0][Z0_W-1:0] cfg_dz_cut,
    input logic [1:0][CONE_W-1:0] cfg_cone_pu,
    input logic [1:0][CONE_W-1:0] cfg_dr2_min,
    input logic [1:0][15:0] cfg_alpha_floor,
    input logic [1:0][PT_W-1:0] cfg_min_wpt,
    input logic [1:0][MAX_REGIONS-1:0][15:0] cfg_median,
    input logic [1:0][MAX_REGIONS-1:0][15:0] cfg_inv_rms,
    input logic [1:0][WEIGHT_ENTRIES-1:0][WEIGHT_W-1:0] cfg_weight,
    input logic [Z0_W-1:0] vertex_z0,

    input logic in_valid,
    input logic in_last,
    input logic [REGION_W-1:0] in_region,
    input dpf_tag_t in_tag,
    input dpf_cand_t [N_CAND-1:0] in_cand,
    input logic [COUNT_W-1:0] in_trunc,

    output logic out_valid,
    output logic out_last,
    output logic [REGION_W-1:0] out_region,
    output dpf_tag_t out_tag,
    output dpf_cand_t [N_CAND-1:0] out_cand,
    output logic [COUNT_W-1:0] out_trunc,
    output logic [COUNT_W-1:0] out_pileup
);

  dpf_cfg_t cfg_bank[2];
  dpf_cand_t cand_in[N_CAND];
  dpf_cand_t cand_out[N_CAND];

  // Only the fields the lane reads are driven, so the rest of both banks is not brought out as ports
  for (genvar b = 0; b < 2; b++) begin : gen_bank
    always_comb begin
      cfg_bank[b] = '0;
      cfg_bank[b].dz_cut = cfg_dz_cut[b];
      cfg_bank[b].cone_pu = cfg_cone_pu[b];
      cfg_bank[b].dr2_min = cfg_dr2_min[b];
      cfg_bank[b].alpha_floor = cfg_alpha_floor[b];
      cfg_bank[b].min_wpt = cfg_min_wpt[b];
      cfg_bank[b].weight = cfg_weight[b];
      for (int r = 0; r < int'(MAX_REGIONS); r++) begin
        cfg_bank[b].region[r].median = cfg_median[b][r];
        cfg_bank[b].region[r].inv_rms = cfg_inv_rms[b][r];
      end
    end
  end

  for (genvar i = 0; i < N_CAND; i++) begin : gen_cand
    assign cand_in[i]  = in_cand[i];
    assign out_cand[i] = cand_out[i];
  end

  dpf_puppi_lane #(
      .N_TRK(N_TRK),
      .N_HAD(N_HAD),
      .N_EM (N_EM),
      .N_MU (N_MU)
  ) u_lane (
      .clk(clk),
      .rst(rst),
      .cfg_bank(cfg_bank),
      .vertex_z0(vertex_z0),
      .in_valid(in_valid),
      .in_last(in_last),
      .in_region(in_region),
      .in_tag(in_tag),
      .in_cand(cand_in),
      .in_trunc(in_trunc),
      .out_valid(out_valid),
      .out_last(out_last),
      .out_region(out_region),
      .out_tag(out_tag),
      .out_cand(cand_out),
      .out_trunc(out_trunc),
      .out_pileup(out_pileup)
  );

endmodule
