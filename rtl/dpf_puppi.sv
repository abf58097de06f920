// Pile-up weighting of the region candidates, one dpf_puppi_lane per region lane
module dpf_puppi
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
    dpf_vertex_if.sink vertex,
    dpf_cand_if.sink cands_in,
    dpf_cand_if.source cands_out
);

  localparam int unsigned LANES = dpf_lanes(N_REGIONS);

  for (genvar l = 0; l < LANES; l++) begin : gen_lane
    dpf_puppi_lane #(
        .LANE (l),
        .N_TRK(N_TRK),
        .N_HAD(N_HAD),
        .N_EM (N_EM),
        .N_MU (N_MU)
    ) u_lane (
        .clk(clk),
        .rst(rst),
        .cfg_bank(cfg.bank),
        .vertex_z0(vertex.z0),
        .in_valid(cands_in.valid[l]),
        .in_last(cands_in.last[l]),
        .in_region(cands_in.region[l]),
        .in_tag(cands_in.tag[l]),
        .in_cand(cands_in.cand[l]),
        .in_trunc(cands_in.trunc[l]),
        .out_valid(cands_out.valid[l]),
        .out_last(cands_out.last[l]),
        .out_region(cands_out.region[l]),
        .out_tag(cands_out.tag[l]),
        .out_cand(cands_out.cand[l]),
        .out_trunc(cands_out.trunc[l]),
        .out_pileup(cands_out.pileup[l])
    );
  end

endmodule
