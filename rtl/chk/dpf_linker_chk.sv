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
    logic [N_HAD-1:0] had_home;
    logic [N_EM-1:0] em_valid;
    logic [N_EM-1:0] em_home;
    logic [N_MU-1:0] mu_valid;
    logic [N_MU-1:0] mu_home;
    logic [TALLY_W-1:0] home;
    logic [TALLY_W-1:0] had;
    logic [TALLY_W-1:0] had_local;
    logic [TALLY_W-1:0] em;
    logic [TALLY_W-1:0] em_local;
    logic [TALLY_W-1:0] mu;
    logic [TALLY_W-1:0] mu_local;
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
      current.trk_home[t]  = in_trk[t].valid && in_trk[t].home;
      current.home += TALLY_W'(current.trk_home[t]);
    end
    for (int h = 0; h < N_HAD; h++) begin
      current.had_valid[h] = in_had[h].valid;
      current.had_home[h]  = in_had[h].valid && in_had[h].home;
      current.had += TALLY_W'(current.had_valid[h]);
      current.had_local += TALLY_W'(current.had_home[h]);
    end
    for (int e = 0; e < N_EM; e++) begin
      current.em_valid[e] = in_em[e].valid;
      current.em_home[e]  = in_em[e].valid && in_em[e].home;
      current.em += TALLY_W'(current.em_valid[e]);
      current.em_local += TALLY_W'(current.em_home[e]);
    end
    for (int m = 0; m < N_MU; m++) begin
      current.mu_valid[m] = in_mu[m].valid;
      current.mu_home[m]  = in_mu[m].valid && in_mu[m].home;
      current.mu += TALLY_W'(current.mu_valid[m]);
      current.mu_local += TALLY_W'(current.mu_home[m]);
    end
    current.home += current.had_local + current.em_local + current.mu_local;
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
  // The count of a track candidate less its track's home bit is the home bit of its linked object, which is a
  // hadronic cluster for a charged hadron, an EM cluster for an electron and a muon for a muon. The tallies wrap,
  // so a count below the track's home bit shows up as a mismatch too.
  logic [TALLY_W-1:0] nobj_out;
  logic [TALLY_W-1:0] neutral_out;
  logic [TALLY_W-1:0] had_local_out;
  logic [TALLY_W-1:0] em_out;
  logic [TALLY_W-1:0] em_local_out;
  logic [TALLY_W-1:0] mu_out;
  logic [TALLY_W-1:0] mu_local_out;
  logic removed_out;
  logic [N_CAND-1:0] slot_home;

  assign slot_home = N_CAND'(sent.trk_home);

  always_comb begin
    logic [TALLY_W-1:0] linked;
    nobj_out = '0;
    neutral_out = '0;
    had_local_out = '0;
    em_out = '0;
    em_local_out = '0;
    mu_out = '0;
    mu_local_out = '0;
    removed_out = 1'b0;
    for (int s = 0; s < N_CAND; s++) begin
      linked = TALLY_W'(out_cand[s].nobj) - TALLY_W'(slot_home[s]);
      if (out_cand[s].valid) begin
        nobj_out += TALLY_W'(out_cand[s].nobj);
        removed_out |= out_cand[s].removed;
        case (out_cand[s].ctype)
          CT_NEUTRAL: begin
            neutral_out += 1'b1;
            had_local_out += linked;
          end
          CT_CHARGED: had_local_out += linked;
          CT_ELECTRON, CT_PHOTON: begin
            em_out += 1'b1;
            em_local_out += linked;
          end
          CT_MUON: begin
            mu_out += 1'b1;
            mu_local_out += linked;
          end
          default: ;
        endcase
      end
    end
  end

  // Every object is in exactly one candidate, and every home object is counted exactly once
  a_nobj_total :
  assert property (@(posedge clk) disable iff (rst) out_valid |-> nobj_out == sent.home);
  a_had_local :
  assert property (@(posedge clk) disable iff (rst) out_valid |-> had_local_out == sent.had_local);
  a_had_neutral :
  assert property (@(posedge clk) disable iff (rst) out_valid |-> neutral_out <= sent.had);
  a_em_once :
  assert property (@(posedge clk) disable iff (rst) out_valid |-> em_out == sent.em);
  a_em_local :
  assert property (@(posedge clk) disable iff (rst) out_valid |-> em_local_out == sent.em_local);
  a_mu_once :
  assert property (@(posedge clk) disable iff (rst) out_valid |-> mu_out == sent.mu);
  a_mu_local :
  assert property (@(posedge clk) disable iff (rst) out_valid |-> mu_local_out == sent.mu_local);
  a_not_removed :
  assert property (@(posedge clk) disable iff (rst) out_valid |-> !removed_out);

  // Track slots, the halo flag follows the track
  for (genvar t = 0; t < N_TRK; t++) begin : gen_track
    a_present :
    assert property (@(posedge clk) disable iff (rst) out_valid |-> out_cand[t].valid == sent.trk_valid[t]);
    a_halo :
    assert property (@(posedge clk) disable iff (rst) out_valid && out_cand[t].valid |->
                     out_cand[t].halo == !sent.trk_home[t]);
    a_track_type :
    assert property (@(posedge clk) disable iff (rst) out_valid && out_cand[t].valid |->
                     out_cand[t].ctype == CT_CHARGED || out_cand[t].ctype == CT_ELECTRON ||
                     out_cand[t].ctype == CT_MUON);
    a_halo_nobj :
    assert property (@(posedge clk) disable iff (rst) out_valid && out_cand[t].valid && out_cand[t].halo |->
                     out_cand[t].nobj <= 2'd1);
    a_home_nobj :
    assert property (@(posedge clk) disable iff (rst) out_valid && out_cand[t].valid && !out_cand[t].halo |->
                     out_cand[t].nobj != 2'd0 && out_cand[t].nobj <= 2'd2);
  end

  // Cluster and muon slots hold only their own object
  for (genvar h = 0; h < N_HAD; h++) begin : gen_had
    a_neutral :
    assert property (@(posedge clk) disable iff (rst) out_valid && out_cand[HAD_SLOT+h].valid |->
                     out_cand[HAD_SLOT+h].ctype == CT_NEUTRAL && sent.had_valid[h] &&
                     out_cand[HAD_SLOT+h].halo == !sent.had_home[h] &&
                     out_cand[HAD_SLOT+h].nobj == 2'(sent.had_home[h]));
  end

  for (genvar e = 0; e < N_EM; e++) begin : gen_em
    a_photon :
    assert property (@(posedge clk) disable iff (rst) out_valid && out_cand[EM_SLOT+e].valid |->
                     out_cand[EM_SLOT+e].ctype == CT_PHOTON && sent.em_valid[e] &&
                     out_cand[EM_SLOT+e].halo == !sent.em_home[e] &&
                     out_cand[EM_SLOT+e].nobj == 2'(sent.em_home[e]));
  end

  for (genvar m = 0; m < N_MU; m++) begin : gen_mu
    a_muon :
    assert property (@(posedge clk) disable iff (rst) out_valid && out_cand[MU_SLOT+m].valid |->
                     out_cand[MU_SLOT+m].ctype == CT_MUON && sent.mu_valid[m] &&
                     out_cand[MU_SLOT+m].halo == !sent.mu_home[m] &&
                     out_cand[MU_SLOT+m].nobj == 2'(sent.mu_home[m]));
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
