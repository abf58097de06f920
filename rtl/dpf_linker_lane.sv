// One linker lane. A region record is held in a chain of registers for the whole LINK_LAT cycles and scanned in the
// 11 cycles after it arrives, CPC clusters per cycle against every track, which gives each muon and EM cluster its
// best track and each track its best hadronic cluster. dpf_linker_resolve turns these picks into decisions while
// the next record is scanned, and the candidate slots are assembled from the last holding register.
module dpf_linker_lane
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

    input dpf_cfg_t cfg_bank[2],

    input logic in_valid,
    input logic in_last,
    input logic [REGION_W-1:0] in_region,
    input dpf_tag_t in_tag,
    input logic [COUNT_W-1:0] in_trunc,
    input dpf_robj_t in_trk[N_TRK],
    input dpf_robj_t in_had[N_HAD],
    input dpf_robj_t in_em[N_EM],
    input dpf_robj_t in_mu[N_MU],

    output logic out_valid,
    output logic out_last,
    output logic [REGION_W-1:0] out_region,
    output dpf_tag_t out_tag,
    output logic [COUNT_W-1:0] out_trunc,
    output dpf_cand_t out_cand[N_CAND]
);

  localparam int unsigned N_CLUS = N_HAD + N_EM + N_MU;
  localparam int unsigned CPC = dpf_clusters_per_cycle(N_HAD, N_EM, N_MU);
  localparam int unsigned SCAN_SLOTS = CPC * REGION_SLOT;
  localparam int unsigned HOLDS = (LINK_LAT + REGION_SLOT - 1) / REGION_SLOT;
  localparam int unsigned TRK_IDX_W = $clog2(N_TRK);
  localparam int unsigned HAD_IDX_W = $clog2(N_HAD);
  localparam int unsigned STEP_W = $clog2(REGION_SLOT);
  localparam int unsigned KEY_W = DR2_W + 1;
  localparam int unsigned GROUP = 8;
  localparam int unsigned GROUPS = 1 << $clog2((N_TRK + GROUP - 1) / GROUP);

  // Offsets from the record strobe. Scan step k reads the first holding register at SCAN_AT + k, the distance
  // units answer DIST_LAT cycles later, and the picks are written one cycle after that.
  localparam int unsigned SCAN_AT = 1;
  localparam int unsigned DIST_LAT = 4;
  localparam int unsigned CONE_AT = SCAN_AT + DIST_LAT - 1;
  localparam int unsigned GROUP_AT = SCAN_AT + DIST_LAT;
  localparam int unsigned PICK_AT = GROUP_AT + 1;
  localparam int unsigned ASSEMBLE_AT = LINK_LAT - 1;

  if (N_TRK > GROUP * 4 || N_TRK < 2) begin : gen_track_check
    $error("dpf_linker_lane: N_TRK must be 2 to 32");
  end
  if (REGION_SLOT * (HOLDS - 1) >= ASSEMBLE_AT || REGION_SLOT * HOLDS < ASSEMBLE_AT) begin : gen_hold_check
    $error("dpf_linker_lane: the last holding register does not cover the assembly cycle");
  end

  typedef struct packed {
    logic last;
    logic [REGION_W-1:0] region;
    dpf_tag_t tag;
    logic [COUNT_W-1:0] trunc;
    dpf_robj_t [N_TRK-1:0] trk;
    dpf_robj_t [N_HAD-1:0] had;
    dpf_robj_t [N_EM-1:0] em;
    dpf_robj_t [N_MU-1:0] mu;
  } record_t;

  typedef struct packed {
    logic [KEY_W-1:0] key;
    logic [TRK_IDX_W-1:0] track;
  } track_pick_t;

  typedef struct packed {
    logic found;
    logic [DR2_W-1:0] dr2;
    logic [HAD_IDX_W-1:0] cluster;
  } had_pick_t;

  function automatic track_pick_t closer(input track_pick_t low, input track_pick_t high);
    return (high.key < low.key) ? high : low;
  endfunction

  // Index of the set bit in a window of strobes, which holds at most one because records are 11 cycles apart
  function automatic logic [STEP_W-1:0] step_of(input logic [REGION_SLOT-1:0] window);
    logic [STEP_W-1:0] step;
    step = '0;
    for (int k = 0; k < REGION_SLOT; k++) begin
      if (window[k]) step |= STEP_W'(k);
    end
    return step;
  endfunction

  function automatic logic [CONE_W-1:0] cone_of(input int unsigned slot, input logic [CONE_W-1:0] cone_had,
                                                input logic [CONE_W-1:0] cone_em, input logic [CONE_W-1:0] cone_mu);
    if (slot < N_HAD) return cone_had;
    if (slot < N_HAD + N_EM) return cone_em;
    return cone_mu;
  endfunction

  // Record strobes
  logic [LINK_LAT-1:1] delayed;
  logic [LINK_LAT-1:0] strobe;

  assign strobe = {delayed, in_valid};

  always_ff @(posedge clk) begin
    if (rst) begin
      delayed <= '0;
    end else begin
      delayed <= strobe[LINK_LAT-2:0];
    end
  end

  // Holding registers, one hop every record period
  record_t [HOLDS-1:0] hold;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      hold[0].last <= in_last;
      hold[0].region <= in_region;
      hold[0].tag <= in_tag;
      hold[0].trunc <= in_trunc;
      for (int t = 0; t < N_TRK; t++) hold[0].trk[t] <= in_trk[t];
      for (int h = 0; h < N_HAD; h++) hold[0].had[h] <= in_had[h];
      for (int e = 0; e < N_EM; e++) hold[0].em[e] <= in_em[e];
      for (int m = 0; m < N_MU; m++) hold[0].mu[m] <= in_mu[m];
    end
    for (int i = 1; i < HOLDS; i++) begin
      if (strobe[REGION_SLOT*i]) hold[i] <= hold[i-1];
    end
  end

  // Scan column select
  logic scan_on;
  logic [STEP_W-1:0] scan_step;
  dpf_robj_t [SCAN_SLOTS-1:0] scan_list;
  dpf_robj_t [CPC-1:0] column;
  logic [CPC-1:0] column_ok;
  logic [N_TRK-1:0] track_ok;

  always_comb begin
    scan_on   = |strobe[SCAN_AT+:REGION_SLOT];
    scan_step = step_of(strobe[SCAN_AT+:REGION_SLOT]);

    scan_list = '0;
    for (int h = 0; h < N_HAD; h++) scan_list[h] = hold[0].had[h];
    for (int e = 0; e < N_EM; e++) scan_list[N_HAD+e] = hold[0].em[e];
    for (int m = 0; m < N_MU; m++) scan_list[N_CLUS-N_MU+m] = hold[0].mu[m];

    for (int j = 0; j < CPC; j++) begin
      column[j] = '0;
      for (int k = 0; k < REGION_SLOT; k++) begin
        if (scan_step == STEP_W'(k)) column[j] = scan_list[CPC*k+j];
      end
      column_ok[j] = scan_on && column[j].valid;
    end

    for (int t = 0; t < N_TRK; t++) track_ok[t] = hold[0].trk[t].valid;
  end

  // Cone of each column at the compare stage
  logic [CONE_AT-SCAN_AT:1] bank_pipe;
  logic [STEP_W-1:0] cone_step;
  logic cone_bank;
  logic [CPC-1:0][CONE_W-1:0] column_cone;

  always_ff @(posedge clk) begin
    bank_pipe <= {bank_pipe[CONE_AT-SCAN_AT-1:1], hold[0].tag.bank};
  end

  always_comb begin
    cone_step = step_of(strobe[CONE_AT+:REGION_SLOT]);
    cone_bank = bank_pipe[CONE_AT-SCAN_AT];
    for (int j = 0; j < CPC; j++) begin
      column_cone[j] = '0;
      for (int k = 0; k < REGION_SLOT; k++) begin
        if (cone_step == STEP_W'(k)) begin
          column_cone[j] = cone_of(CPC * k + j, cfg_bank[cone_bank].cone_had, cfg_bank[cone_bank].cone_em,
                                   cfg_bank[cone_bank].cone_mu);
        end
      end
    end
  end

  // Distance units
  logic [CPC-1:0][N_TRK-1:0] in_cone;
  logic [CPC-1:0][N_TRK-1:0][DR2_W-1:0] dr2;

  for (genvar j = 0; j < CPC; j++) begin : gen_column
    for (genvar t = 0; t < N_TRK; t++) begin : gen_track
      dpf_linker_dist u_dist (
          .clk(clk),
          .pair_ok(column_ok[j] && track_ok[t]),
          .cluster_eta(column[j].obj.eta),
          .cluster_phi(column[j].obj.phi),
          .track_eta(hold[0].trk[t].obj.eta),
          .track_phi(hold[0].trk[t].obj.phi),
          .cone(column_cone[j]),
          .in_cone(in_cone[j][t]),
          .dr2(dr2[j][t])
      );
    end
  end

  // Closest track per column, first over groups of eight
  logic [STEP_W-1:0] group_step;
  logic [CPC-1:0] column_had;
  logic [CPC-1:0][HAD_IDX_W-1:0] column_cluster;
  track_pick_t [CPC-1:0][GROUPS-1:0] group_best;
  had_pick_t [N_TRK-1:0] had_step;

  always_comb begin
    group_step = step_of(strobe[GROUP_AT+:REGION_SLOT]);
    for (int j = 0; j < CPC; j++) begin
      column_had[j] = 1'b0;
      column_cluster[j] = '0;
      for (int k = 0; k < REGION_SLOT; k++) begin
        if (group_step == STEP_W'(k) && CPC * k + j < N_HAD) begin
          column_had[j] = 1'b1;
          column_cluster[j] = HAD_IDX_W'(CPC * k + j);
        end
      end
    end
  end

  track_pick_t [CPC-1:0][GROUPS-1:0] group_next;
  had_pick_t [N_TRK-1:0] had_next;

  always_comb begin
    for (int j = 0; j < CPC; j++) begin
      for (int g = 0; g < GROUPS; g++) begin
        track_pick_t node[GROUP];
        for (int i = 0; i < GROUP; i++) begin
          node[i].key   = '1;
          node[i].track = TRK_IDX_W'(GROUP * g + i);
          if (GROUP * g + i < N_TRK) node[i].key = {!in_cone[j][GROUP*g+i], dr2[j][GROUP*g+i]};
        end
        for (int w = GROUP / 2; w > 0; w = w / 2) begin
          for (int i = 0; i < w; i++) node[i] = closer(node[2*i], node[2*i+1]);
        end
        group_next[j][g] = node[0];
      end
    end
  end

  // Closest hadronic cluster per track within the step, lower column first on ties
  always_comb begin
    for (int t = 0; t < N_TRK; t++) begin
      had_next[t] = '0;
      for (int j = 0; j < CPC; j++) begin
        if (column_had[j] && in_cone[j][t] && (!had_next[t].found || dr2[j][t] < had_next[t].dr2)) begin
          had_next[t] = '{found: 1'b1, dr2: dr2[j][t], cluster: column_cluster[j]};
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    group_best <= group_next;
    had_step   <= had_next;
  end

  // Picks
  logic pick_on;
  logic [STEP_W-1:0] pick_step;
  track_pick_t [CPC-1:0] column_best;
  logic [N_MU-1:0] mu_found;
  logic [N_MU-1:0][TRK_IDX_W-1:0] mu_track;
  logic [N_MU-1:0][DR2_W-1:0] mu_dr2;
  logic [N_EM-1:0] em_found;
  logic [N_EM-1:0][TRK_IDX_W-1:0] em_track;
  logic [N_EM-1:0][DR2_W-1:0] em_dr2;
  had_pick_t [N_TRK-1:0] had_best;
  logic [N_TRK-1:0] had_found;
  logic [N_TRK-1:0][HAD_IDX_W-1:0] had_cluster;

  always_comb begin
    pick_on   = |strobe[PICK_AT+:REGION_SLOT];
    pick_step = step_of(strobe[PICK_AT+:REGION_SLOT]);
    for (int j = 0; j < CPC; j++) begin
      track_pick_t node[GROUPS];
      for (int g = 0; g < GROUPS; g++) node[g] = group_best[j][g];
      for (int w = GROUPS / 2; w > 0; w = w / 2) begin
        for (int i = 0; i < w; i++) node[i] = closer(node[2*i], node[2*i+1]);
      end
      column_best[j] = node[0];
    end
  end

  always_ff @(posedge clk) begin
    if (pick_on) begin
      for (int e = 0; e < N_EM; e++) begin
        if (pick_step == STEP_W'((N_HAD + e) / CPC)) begin
          em_found[e] <= !column_best[(N_HAD+e)%CPC].key[DR2_W];
          em_dr2[e]   <= column_best[(N_HAD+e)%CPC].key[DR2_W-1:0];
          em_track[e] <= column_best[(N_HAD+e)%CPC].track;
        end
      end
      for (int m = 0; m < N_MU; m++) begin
        if (pick_step == STEP_W'((N_HAD + N_EM + m) / CPC)) begin
          mu_found[m] <= !column_best[(N_HAD+N_EM+m)%CPC].key[DR2_W];
          mu_dr2[m]   <= column_best[(N_HAD+N_EM+m)%CPC].key[DR2_W-1:0];
          mu_track[m] <= column_best[(N_HAD+N_EM+m)%CPC].track;
        end
      end
      for (int t = 0; t < N_TRK; t++) begin
        if (pick_step == '0 || (had_step[t].found && (!had_best[t].found || had_step[t].dr2 < had_best[t].dr2))) begin
          had_best[t] <= had_step[t];
        end
      end
    end
  end

  always_comb begin
    for (int t = 0; t < N_TRK; t++) begin
      had_found[t]   = had_best[t].found;
      had_cluster[t] = had_best[t].cluster;
    end
  end

  // Arbitration, thresholds and hadronic sums
  dpf_ctype_e [N_TRK-1:0] trk_ctype;
  logic [N_TRK-1:0][1:0] trk_nobj;
  logic [N_HAD-1:0] had_neutral;
  logic [N_HAD-1:0][PT_W-1:0] had_pt;
  logic [N_EM-1:0] em_photon;
  logic [N_EM-1:0][PT_W-1:0] em_pt;
  logic [N_MU-1:0] mu_free;

  logic [N_TRK-1:0][PT_W-1:0] early_trk_pt;
  logic [N_EM-1:0][PT_W-1:0] early_em_pt;
  logic [N_EM-1:0][ETA_W-1:0] early_em_eta;
  logic [N_EM-1:0] early_em_home;
  logic [N_MU-1:0] early_mu_home;
  logic [N_TRK-1:0][PT_W-1:0] middle_trk_pt;
  logic [N_TRK-1:0] middle_trk_home;
  logic [N_EM-1:0][PT_W-1:0] middle_em_pt;
  logic [N_HAD-1:0][PT_W-1:0] late_had_pt;
  logic [N_HAD-1:0][ETA_W-1:0] late_had_eta;
  logic [N_HAD-1:0] late_had_home;

  always_comb begin
    for (int t = 0; t < N_TRK; t++) begin
      early_trk_pt[t] = hold[1].trk[t].obj.pt;
      middle_trk_pt[t] = hold[2].trk[t].obj.pt;
      middle_trk_home[t] = hold[2].trk[t].home;
    end
    for (int e = 0; e < N_EM; e++) begin
      early_em_pt[e]   = hold[1].em[e].obj.pt;
      early_em_eta[e]  = hold[1].em[e].obj.eta;
      early_em_home[e] = hold[1].em[e].home;
      middle_em_pt[e]  = hold[2].em[e].obj.pt;
    end
    for (int m = 0; m < N_MU; m++) early_mu_home[m] = hold[1].mu[m].home;
    for (int h = 0; h < N_HAD; h++) begin
      late_had_pt[h]   = hold[3].had[h].obj.pt;
      late_had_eta[h]  = hold[3].had[h].obj.eta;
      late_had_home[h] = hold[3].had[h].home;
    end
  end

  dpf_linker_resolve #(
      .N_TRK(N_TRK),
      .N_HAD(N_HAD),
      .N_EM (N_EM),
      .N_MU (N_MU)
  ) u_resolve (
      .clk(clk),
      .strobe(strobe),
      .res_had({cfg_bank[1].res_had, cfg_bank[0].res_had}),
      .res_em({cfg_bank[1].res_em, cfg_bank[0].res_em}),
      .mu_found(mu_found),
      .mu_track(mu_track),
      .mu_dr2(mu_dr2),
      .em_found(em_found),
      .em_track(em_track),
      .em_dr2(em_dr2),
      .had_found(had_found),
      .had_cluster(had_cluster),
      .early_bank(hold[1].tag.bank),
      .early_trk_pt(early_trk_pt),
      .early_em_pt(early_em_pt),
      .early_em_eta(early_em_eta),
      .early_em_home(early_em_home),
      .early_mu_home(early_mu_home),
      .middle_trk_pt(middle_trk_pt),
      .middle_trk_home(middle_trk_home),
      .middle_em_pt(middle_em_pt),
      .late_bank(hold[3].tag.bank),
      .late_had_pt(late_had_pt),
      .late_had_eta(late_had_eta),
      .late_had_home(late_had_home),
      .trk_ctype(trk_ctype),
      .trk_nobj(trk_nobj),
      .had_neutral(had_neutral),
      .had_pt(had_pt),
      .em_photon(em_photon),
      .em_pt(em_pt),
      .mu_free(mu_free)
  );

  // Candidate slots
  // The halo flag follows the position object. A cluster or free muon candidate counts only its own object.
  dpf_cand_t cand[N_CAND];

  always_comb begin
    for (int s = 0; s < N_CAND; s++) cand[s] = '0;

    for (int t = 0; t < N_TRK; t++) begin
      dpf_robj_t track;
      track = hold[HOLDS-1].trk[t];
      if (track.valid) begin
        cand[t].valid = 1'b1;
        cand[t].ctype = trk_ctype[t];
        cand[t].halo = !track.home;
        cand[t].nobj = trk_nobj[t];
        cand[t].pt = track.obj.pt;
        cand[t].eta = track.obj.eta;
        cand[t].phi = track.obj.phi;
        cand[t].z0 = track.obj.z0;
      end
    end

    for (int h = 0; h < N_HAD; h++) begin
      dpf_robj_t cluster;
      cluster = hold[HOLDS-1].had[h];
      if (cluster.valid && had_neutral[h]) begin
        cand[N_TRK+h].valid = 1'b1;
        cand[N_TRK+h].ctype = CT_NEUTRAL;
        cand[N_TRK+h].halo = !cluster.home;
        cand[N_TRK+h].nobj = 2'(cluster.home);
        cand[N_TRK+h].pt = had_pt[h];
        cand[N_TRK+h].eta = cluster.obj.eta;
        cand[N_TRK+h].phi = cluster.obj.phi;
      end
    end

    for (int e = 0; e < N_EM; e++) begin
      dpf_robj_t cluster;
      cluster = hold[HOLDS-1].em[e];
      if (cluster.valid && em_photon[e]) begin
        cand[N_TRK+N_HAD+e].valid = 1'b1;
        cand[N_TRK+N_HAD+e].ctype = CT_PHOTON;
        cand[N_TRK+N_HAD+e].halo = !cluster.home;
        cand[N_TRK+N_HAD+e].nobj = 2'(cluster.home);
        cand[N_TRK+N_HAD+e].pt = em_pt[e];
        cand[N_TRK+N_HAD+e].eta = cluster.obj.eta;
        cand[N_TRK+N_HAD+e].phi = cluster.obj.phi;
      end
    end

    for (int m = 0; m < N_MU; m++) begin
      dpf_robj_t muon;
      muon = hold[HOLDS-1].mu[m];
      if (muon.valid && mu_free[m]) begin
        cand[N_TRK+N_HAD+N_EM+m].valid = 1'b1;
        cand[N_TRK+N_HAD+N_EM+m].ctype = CT_MUON;
        cand[N_TRK+N_HAD+N_EM+m].halo = !muon.home;
        cand[N_TRK+N_HAD+N_EM+m].nobj = 2'(muon.home);
        cand[N_TRK+N_HAD+N_EM+m].pt = muon.obj.pt;
        cand[N_TRK+N_HAD+N_EM+m].eta = muon.obj.eta;
        cand[N_TRK+N_HAD+N_EM+m].phi = muon.obj.phi;
      end
    end
  end

  // Output record
  always_ff @(posedge clk) begin
    if (rst) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= strobe[ASSEMBLE_AT];
    end
  end

  always_ff @(posedge clk) begin
    if (strobe[ASSEMBLE_AT]) begin
      out_last <= hold[HOLDS-1].last;
      out_region <= hold[HOLDS-1].region;
      out_tag <= hold[HOLDS-1].tag;
      out_trunc <= hold[HOLDS-1].trunc;
      for (int s = 0; s < N_CAND; s++) out_cand[s] <= cand[s];
    end
  end

endmodule
