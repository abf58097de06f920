// Linker lane assertions
module dpf_linker_chk
  import dpf_pkg::*;
#(
    parameter int unsigned N_TRK  = 24,
    parameter int unsigned N_HAD  = 16,
    parameter int unsigned N_EM   = 12,
    parameter int unsigned N_MU   = 4,
    parameter int unsigned N_CAND = N_TRK + N_HAD + N_EM + N_MU
) (
    input logic clk,
    input logic rst,
    input logic in_valid,
    input logic in_last,
    input logic [REGION_W-1:0] in_region,
    input dpf_tag_t in_tag,
    input logic [COUNT_W-1:0] in_trunc,
    input dpf_robj_t in_trk[N_TRK],
    input dpf_robj_t in_had[N_HAD],
    input dpf_robj_t in_em[N_EM],
    input dpf_robj_t in_mu[N_MU],
    input logic out_valid,
    input logic out_last,
    input logic [REGION_W-1:0] out_region,
    input dpf_tag_t out_tag,
    input logic [COUNT_W-1:0] out_trunc,
    input dpf_cand_t out_cand[N_CAND]
);

  localparam int unsigned HAD_SLOT = N_TRK;
  localparam int unsigned EM_SLOT = N_TRK + N_HAD;
  localparam int unsigned MU_SLOT = N_TRK + N_HAD + N_EM;
  localparam int unsigned TALLY_W = 8;

  // Record spacing
  logic [3:0] since;

  always_ff @(posedge clk) begin
    if (rst) begin
      since <= 4'(REGION_SLOT);
    end else if (in_valid) begin
      since <= 4'd1;
    end else if (since < 4'(REGION_SLOT)) begin
      since <= since + 4'd1;
    end
  end

  a_spacing :
  assert property (@(posedge clk) disable iff (rst) in_valid |-> since == 4'(REGION_SLOT));

  // Latency and record fields
  typedef struct packed {
    logic valid;
    logic last;
    logic [REGION_W-1:0] region;
    dpf_tag_t tag;
    logic [COUNT_W-1:0] trunc;
    logic [N_TRK-1:0] trk_valid;
    logic [N_TRK-1:0] trk_home;
    logic [N_HAD-1:0] had_valid;
    logic [N_EM-1:0] em_valid;
    logic [N_MU-1:0] mu_valid;
    logic [TALLY_W-1:0] home;
    logic [TALLY_W-1:0] had;
    logic [TALLY_W-1:0] em;
    logic [TALLY_W-1:0] mu;
  } summary_t;

  summary_t current;
  summary_t history [LINK_LAT];
  summary_t sent;

  always_comb begin
    current = '0;
    current.valid = in_valid;
    current.last = in_last;
    current.region = in_region;
    current.tag = in_tag;
    current.trunc = in_trunc;
    for (int t = 0; t < N_TRK; t++) begin
      current.trk_valid[t] = in_trk[t].valid;
      current.trk_home[t]  = in_trk[t].home;
      current.home += TALLY_W'(in_trk[t].valid && in_trk[t].home);
    end
    for (int h = 0; h < N_HAD; h++) begin
      current.had_valid[h] = in_had[h].valid && in_had[h].home;
      current.had += TALLY_W'(current.had_valid[h]);
    end
    for (int e = 0; e < N_EM; e++) begin
      current.em_valid[e] = in_em[e].valid && in_em[e].home;
      current.em += TALLY_W'(current.em_valid[e]);
    end
    for (int m = 0; m < N_MU; m++) begin
      current.mu_valid[m] = in_mu[m].valid && in_mu[m].home;
      current.mu += TALLY_W'(current.mu_valid[m]);
    end
    current.home += current.had + current.em + current.mu;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int i = 0; i < LINK_LAT; i++) history[i] <= '0;
    end else begin
      history[0] <= current;
      for (int i = 1; i < LINK_LAT; i++) history[i] <= history[i-1];
    end
  end

  assign sent = history[LINK_LAT-1];

  a_latency :
  assert property (@(posedge clk) disable iff (rst) in_valid |-> ##LINK_LAT out_valid);
  a_no_extra :
  assert property (@(posedge clk) disable iff (rst) out_valid |-> sent.valid);
  a_record :
  assert property (@(posedge clk) disable iff (rst) out_valid |-> out_region == sent.region &&
                   out_last == sent.last && out_tag == sent.tag && out_trunc == sent.trunc);

  // Objects represented
  logic [TALLY_W-1:0] nobj_out;
  logic [TALLY_W-1:0] had_out;
  logic [TALLY_W-1:0] em_out;
  logic [TALLY_W-1:0] mu_out;
  logic removed_out;

  always_comb begin
    nobj_out = '0;
    had_out = '0;
    em_out = '0;
    mu_out = '0;
    removed_out = 1'b0;
    for (int s = 0; s < N_CAND; s++) begin
      if (out_cand[s].valid) begin
        nobj_out += TALLY_W'(out_cand[s].nobj);
        removed_out |= out_cand[s].removed;
        if (out_cand[s].ctype == CT_NEUTRAL) had_out += 1'b1;
        if (out_cand[s].ctype == CT_CHARGED && !out_cand[s].halo && out_cand[s].nobj == 2'd2) had_out += 1'b1;
        if (out_cand[s].ctype == CT_ELECTRON || out_cand[s].ctype == CT_PHOTON) em_out += 1'b1;
        if (out_cand[s].ctype == CT_MUON) mu_out += 1'b1;
      end
    end
  end

  // Every home object is represented exactly once, by type and in total
  a_nobj_total :
  assert property (@(posedge clk) disable iff (rst) out_valid |-> nobj_out == sent.home);
  a_had_once :
  assert property (@(posedge clk) disable iff (rst) out_valid |-> had_out == sent.had);
  a_em_once :
  assert property (@(posedge clk) disable iff (rst) out_valid |-> em_out == sent.em);
  a_mu_once :
  assert property (@(posedge clk) disable iff (rst) out_valid |-> mu_out == sent.mu);
  a_not_removed :
  assert property (@(posedge clk) disable iff (rst) out_valid |-> !removed_out);

  // Track slots, halo tracks represent nothing
  for (genvar t = 0; t < N_TRK; t++) begin : gen_track
    a_present :
    assert property (@(posedge clk) disable iff (rst) out_valid |-> out_cand[t].valid == sent.trk_valid[t]);
    a_halo :
    assert property (@(posedge clk) disable iff (rst) out_valid && out_cand[t].valid |->
                     out_cand[t].halo == !sent.trk_home[t]);
    a_halo_nobj :
    assert property (@(posedge clk) disable iff (rst) out_valid && out_cand[t].valid && out_cand[t].halo |->
                     out_cand[t].nobj == 2'd0 && out_cand[t].ctype == CT_CHARGED);
    a_home_nobj :
    assert property (@(posedge clk) disable iff (rst) out_valid && out_cand[t].valid && !out_cand[t].halo |->
                     out_cand[t].nobj != 2'd0 && (out_cand[t].ctype == CT_CHARGED ||
                     out_cand[t].ctype == CT_ELECTRON || out_cand[t].ctype == CT_MUON));
  end

  // Cluster and muon slots hold only their own object
  for (genvar h = 0; h < N_HAD; h++) begin : gen_had
    a_neutral :
    assert property (@(posedge clk) disable iff (rst) out_valid && out_cand[HAD_SLOT+h].valid |->
                     out_cand[HAD_SLOT+h].ctype == CT_NEUTRAL && out_cand[HAD_SLOT+h].nobj == 2'd1 &&
                     !out_cand[HAD_SLOT+h].halo && sent.had_valid[h]);
  end

  for (genvar e = 0; e < N_EM; e++) begin : gen_em
    a_photon :
    assert property (@(posedge clk) disable iff (rst) out_valid && out_cand[EM_SLOT+e].valid |->
                     out_cand[EM_SLOT+e].ctype == CT_PHOTON && out_cand[EM_SLOT+e].nobj == 2'd1 &&
                     !out_cand[EM_SLOT+e].halo && sent.em_valid[e]);
  end

  for (genvar m = 0; m < N_MU; m++) begin : gen_mu
    a_muon :
    assert property (@(posedge clk) disable iff (rst) out_valid && out_cand[MU_SLOT+m].valid |->
                     out_cand[MU_SLOT+m].ctype == CT_MUON && out_cand[MU_SLOT+m].nobj == 2'd1 &&
                     !out_cand[MU_SLOT+m].halo && sent.mu_valid[m]);
  end

endmodule

bind dpf_linker_lane dpf_linker_chk #(
    .N_TRK (N_TRK),
    .N_HAD (N_HAD),
    .N_EM  (N_EM),
    .N_MU  (N_MU),
    .N_CAND(N_CAND)
) u_linker_chk (
    .clk(clk),
    .rst(rst),
    .in_valid(in_valid),
    .in_last(in_last),
    .in_region(in_region),
    .in_tag(in_tag),
    .in_trunc(in_trunc),
    .in_trk(in_trk),
    .in_had(in_had),
    .in_em(in_em),
    .in_mu(in_mu),
    .out_valid(out_valid),
    .out_last(out_last),
    .out_region(out_region),
    .out_tag(out_tag),
    .out_trunc(out_trunc),
    .out_cand(out_cand)
);
