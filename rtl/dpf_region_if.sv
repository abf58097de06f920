// Region object sets, one record per lane every 11 cycles
interface dpf_region_if #(
    parameter int unsigned LANES = 1,
    parameter int unsigned N_TRK = 24,
    parameter int unsigned N_HAD = 16,
    parameter int unsigned N_EM = 12,
    parameter int unsigned N_MU = 4
);
  import dpf_pkg::*;

  logic valid[LANES];
  logic last[LANES];
  logic [REGION_W-1:0] region[LANES];
  dpf_tag_t tag[LANES];
  dpf_robj_t trk[LANES][N_TRK];
  dpf_robj_t had[LANES][N_HAD];
  dpf_robj_t em[LANES][N_EM];
  dpf_robj_t mu[LANES][N_MU];
  logic [COUNT_W-1:0] trunc[LANES];

  modport source(output valid, output last, output region, output tag, output trk, output had, output em, output mu,
                 output trunc);
  modport sink(input valid, input last, input region, input tag, input trk, input had, input em, input mu,
               input trunc);
endinterface
