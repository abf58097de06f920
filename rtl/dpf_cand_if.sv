// Region candidates, one record per lane every 11 cycles
interface dpf_cand_if #(
    parameter int unsigned LANES = 1,
    parameter int unsigned N_CAND = 56
);
  import dpf_pkg::*;

  logic valid[LANES];
  logic last[LANES];
  logic [REGION_W-1:0] region[LANES];
  dpf_tag_t tag[LANES];
  dpf_cand_t cand[LANES][N_CAND];
  logic [COUNT_W-1:0] trunc[LANES];
  logic [COUNT_W-1:0] pileup[LANES];

  modport source(output valid, output last, output region, output tag, output cand, output trunc, output pileup);
  modport sink(input valid, input last, input region, input tag, input cand, input trunc, input pileup);
endinterface
