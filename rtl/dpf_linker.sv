// Particle-flow linker, one dpf_linker_lane per region lane
module dpf_linker
  import dpf_pkg::*;
#(
    parameter int unsigned N_REGIONS = 6,
    parameter int unsigned N_TRK = 24,
    parameter int unsigned N_HAD = 16,
    parameter int unsigned N_EM = 12,
    parameter int unsigned N_MU = 4
) (
    input logic clk,
    input logic rst,
    dpf_cfg_if.sink cfg,
    dpf_region_if.sink regions,
    dpf_cand_if.source cands
);

  localparam int unsigned LANES = dpf_lanes(N_REGIONS);

  for (genvar l = 0; l < LANES; l++) begin : gen_lane
    dpf_linker_lane #(
        .N_TRK(N_TRK),
        .N_HAD(N_HAD),
        .N_EM (N_EM),
        .N_MU (N_MU)
    ) u_lane (
        .clk(clk),
        .rst(rst),
        .cfg_bank(cfg.bank),
        .in_valid(regions.valid[l]),
        .in_last(regions.last[l]),
        .in_region(regions.region[l]),
        .in_tag(regions.tag[l]),
        .in_trunc(regions.trunc[l]),
        .in_trk(regions.trk[l]),
        .in_had(regions.had[l]),
        .in_em(regions.em[l]),
        .in_mu(regions.mu[l]),
        .out_valid(cands.valid[l]),
        .out_last(cands.last[l]),
        .out_region(cands.region[l]),
        .out_tag(cands.tag[l]),
        .out_trunc(cands.trunc[l]),
        .out_cand(cands.cand[l])
    );

    assign cands.pileup[l] = '0;
  end

endmodule
