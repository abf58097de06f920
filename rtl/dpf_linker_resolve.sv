// Resolve stages of a linker lane. The picks of the scan are arbitrated between muons and then EM clusters, the EM
// excess is tested against res_em, and the track pT of every unclaimed track is summed per hadronic cluster, three
// tracks per cycle, before the res_had test decides between a neutral hadron and an absorbed cluster. All stages
// run on the record strobe of the lane.
module dpf_linker_resolve
  import dpf_pkg::*;
#(
    parameter int unsigned N_TRK = 24,
    parameter int unsigned N_HAD = 16,
    parameter int unsigned N_EM = 12,
    parameter int unsigned N_MU = 4,
    parameter int unsigned TRK_IDX_W = $clog2(N_TRK),
    parameter int unsigned HAD_IDX_W = $clog2(N_HAD)
) (
    input logic clk,
    input logic [LINK_LAT-1:0] strobe,
    input logic [1:0][RES_ENTRIES-1:0][15:0] res_had,
    input logic [1:0][RES_ENTRIES-1:0][15:0] res_em,

    input logic [N_MU-1:0] mu_found,
    input logic [N_MU-1:0][TRK_IDX_W-1:0] mu_track,
    input logic [N_MU-1:0][DR2_W-1:0] mu_dr2,
    input logic [N_EM-1:0] em_found,
    input logic [N_EM-1:0][TRK_IDX_W-1:0] em_track,
    input logic [N_EM-1:0][DR2_W-1:0] em_dr2,
    input logic [N_TRK-1:0] had_found,
    input logic [N_TRK-1:0][HAD_IDX_W-1:0] had_cluster,

    input logic early_bank,
    input logic [N_TRK-1:0][PT_W-1:0] early_trk_pt,
    input logic [N_EM-1:0][PT_W-1:0] early_em_pt,
    input logic [N_EM-1:0][ETA_W-1:0] early_em_eta,
    input logic [N_EM-1:0] early_em_home,
    input logic [N_MU-1:0] early_mu_home,
    input logic [N_TRK-1:0][PT_W-1:0] middle_trk_pt,
    input logic [N_TRK-1:0] middle_trk_home,
    input logic [N_EM-1:0][PT_W-1:0] middle_em_pt,
    input logic late_bank,
    input logic [N_HAD-1:0][PT_W-1:0] late_had_pt,
    input logic [N_HAD-1:0][ETA_W-1:0] late_had_eta,
    input logic [N_HAD-1:0] late_had_home,

    output dpf_ctype_e [N_TRK-1:0] trk_ctype,
    output logic [N_TRK-1:0][1:0] trk_nobj,
    output logic [N_HAD-1:0] had_neutral,
    output logic [N_HAD-1:0][PT_W-1:0] had_pt,
    output logic [N_EM-1:0] em_photon,
    output logic [N_EM-1:0][PT_W-1:0] em_pt,
    output logic [N_MU-1:0] mu_free
);

  localparam int unsigned RES_IDX_W = $clog2(RES_ENTRIES);
  localparam int unsigned STEP_W = $clog2(REGION_SLOT);
  localparam int unsigned STREAM_TRACKS = 3;
  localparam int unsigned STREAM_SLOTS = STREAM_TRACKS * REGION_SLOT;
  localparam int unsigned SUM_W = PT_W + $clog2(STREAM_SLOTS);

  // Stage offsets from the record strobe. A stage register is written by its strobe and then holds for at least
  // one record period, so a stage may read anything written in the 11 cycles before it. The scan picks are
  // complete at MU_ARB_AT, and early, middle and late objects are valid in 12..22, 23..33 and 34..44.
  localparam int unsigned MU_ARB_AT = 17;
  localparam int unsigned EM_PREP_AT = 18;
  localparam int unsigned EM_ARB_AT = 19;
  localparam int unsigned EM_WON_AT = 20;
  localparam int unsigned EM_EXCESS_AT = 21;
  localparam int unsigned EM_SPLIT_AT = 22;
  localparam int unsigned HAD_SELECT_AT = 22;
  localparam int unsigned TRK_SPLIT_AT = 23;
  localparam int unsigned OWNER_AT = 23;
  localparam int unsigned STREAM_AT = 23;
  localparam int unsigned DECIDE_AT = 25;
  localparam int unsigned OWNER_HOLD_AT = 34;
  localparam int unsigned DECIDE_HOLD_AT = 36;
  localparam int unsigned HAD_INDEX_AT = 36;
  localparam int unsigned HAD_EXCESS_AT = STREAM_AT + REGION_SLOT + 3;
  localparam int unsigned HAD_DECIDE_AT = HAD_EXCESS_AT + 1;
  localparam int unsigned ABSORB_AT = HAD_DECIDE_AT + 1;

  if (N_TRK > STREAM_SLOTS) begin : gen_stream_check
    $error("dpf_linker_resolve: %0d tracks do not fit in one sum pass", N_TRK);
  end

  // Position of the leading one, 0 for a zero pT
  function automatic logic [3:0] leading_one(input logic [PT_W-1:0] value);
    logic [3:0] position;
    position = '0;
    for (int b = 0; b < PT_W; b++) begin
      if (value[b]) position = 4'(b);
    end
    return position;
  endfunction

  function automatic logic [RES_IDX_W-1:0] res_index(input logic [PT_W-1:0] pt, input logic [ETA_W-1:0] eta);
    logic [ETA_W-1:0] magnitude;
    logic [1:0] eta_bin;
    magnitude = eta[ETA_W-1] ? -eta : eta;
    eta_bin   = (magnitude >= ETA_W'(512)) ? 2'd3 : magnitude[8:7];
    return {eta_bin, leading_one(pt)};
  endfunction

  // Muon arbitration, closest muon then lowest
  logic [N_MU-1:0] mu_win_next;
  logic [N_MU-1:0] mu_win;
  logic [N_MU-1:0][TRK_IDX_W-1:0] mu_track_r;
  logic [N_EM-1:0] em_found_r;
  logic [N_EM-1:0][TRK_IDX_W-1:0] em_track_r;
  logic [N_EM-1:0][DR2_W-1:0] em_dr2_r;
  logic [N_TRK-1:0] had_found_r;
  logic [N_TRK-1:0][HAD_IDX_W-1:0] had_cluster_r;

  always_comb begin
    for (int m = 0; m < N_MU; m++) begin
      mu_win_next[m] = mu_found[m];
      for (int n = 0; n < N_MU; n++) begin
        if (n != m && mu_found[n] && mu_track[n] == mu_track[m] &&
            (mu_dr2[n] < mu_dr2[m] || (n < m && mu_dr2[n] == mu_dr2[m]))) begin
          mu_win_next[m] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (strobe[MU_ARB_AT]) begin
      mu_win <= mu_win_next;
      mu_track_r <= mu_track;
      em_found_r <= em_found;
      em_track_r <= em_track;
      em_dr2_r <= em_dr2;
      had_found_r <= had_found;
      had_cluster_r <= had_cluster;
    end
  end

  // Tracks won by muons, and EM picks that survive them
  logic [N_TRK-1:0] trk_mu_won;
  logic [N_TRK-1:0] trk_mu_home;
  logic [ N_EM-1:0] em_alive;

  always_ff @(posedge clk) begin
    if (strobe[EM_PREP_AT]) begin
      for (int t = 0; t < N_TRK; t++) begin
        trk_mu_won[t]  <= 1'b0;
        trk_mu_home[t] <= 1'b0;
        for (int m = 0; m < N_MU; m++) begin
          if (mu_win[m] && mu_track_r[m] == TRK_IDX_W'(t)) begin
            trk_mu_won[t]  <= 1'b1;
            trk_mu_home[t] <= early_mu_home[m];
          end
        end
      end
      for (int e = 0; e < N_EM; e++) begin
        em_alive[e] <= em_found_r[e];
        for (int m = 0; m < N_MU; m++) begin
          if (mu_win[m] && mu_track_r[m] == em_track_r[e]) em_alive[e] <= 1'b0;
        end
      end
    end
  end

  // EM arbitration, closest cluster then lowest
  logic [N_EM-1:0] em_win_next;
  logic [N_EM-1:0] em_win;
  logic [N_EM-1:0][RES_IDX_W-1:0] em_index;

  always_comb begin
    for (int e = 0; e < N_EM; e++) begin
      em_win_next[e] = em_alive[e];
      for (int f = 0; f < N_EM; f++) begin
        if (f != e && em_alive[f] && em_track_r[f] == em_track_r[e] &&
            (em_dr2_r[f] < em_dr2_r[e] || (f < e && em_dr2_r[f] == em_dr2_r[e]))) begin
          em_win_next[e] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (strobe[EM_ARB_AT]) begin
      em_win <= em_win_next;
      for (int e = 0; e < N_EM; e++) em_index[e] <= res_index(early_em_pt[e], early_em_eta[e]);
    end
  end

  // Tracks won by EM clusters, and the EM threshold
  logic [N_TRK-1:0] trk_em_won;
  logic [N_TRK-1:0] trk_em_home;
  logic [N_EM-1:0][PT_W-1:0] em_trk_pt;
  logic [N_EM-1:0][15:0] em_threshold;

  always_ff @(posedge clk) begin
    if (strobe[EM_WON_AT]) begin
      for (int t = 0; t < N_TRK; t++) begin
        trk_em_won[t]  <= 1'b0;
        trk_em_home[t] <= 1'b0;
        for (int e = 0; e < N_EM; e++) begin
          if (em_win[e] && em_track_r[e] == TRK_IDX_W'(t)) begin
            trk_em_won[t]  <= 1'b1;
            trk_em_home[t] <= early_em_home[e];
          end
        end
      end
      for (int e = 0; e < N_EM; e++) begin
        em_trk_pt[e] <= early_trk_pt[em_track_r[e]];
        em_threshold[e] <= res_em[early_bank][em_index[e]];
      end
    end
  end

  // EM excess
  logic [N_EM-1:0][PT_W:0] em_excess;
  logic [N_EM-1:0] em_split;

  always_ff @(posedge clk) begin
    if (strobe[EM_EXCESS_AT]) begin
      for (int e = 0; e < N_EM; e++) em_excess[e] <= {1'b0, early_em_pt[e]} - {1'b0, em_trk_pt[e]};
    end
  end

  always_ff @(posedge clk) begin
    if (strobe[EM_SPLIT_AT]) begin
      for (int e = 0; e < N_EM; e++) begin
        em_split[e] <= em_win[e] && $signed(em_excess[e]) > $signed({1'b0, em_threshold[e]});
      end
    end
  end

  // Tracks left for the hadronic clusters
  logic [N_TRK-1:0] had_select;
  logic [N_TRK-1:0][HAD_IDX_W-1:0] had_select_cluster;

  always_ff @(posedge clk) begin
    if (strobe[HAD_SELECT_AT]) begin
      for (int t = 0; t < N_TRK; t++) begin
        had_select[t] <= had_found_r[t] && !trk_mu_won[t] && !trk_em_won[t];
        had_select_cluster[t] <= had_cluster_r[t];
      end
    end
  end

  // EM split per track, and the lowest track of each hadronic cluster
  logic [N_TRK-1:0] trk_em_split;
  logic [N_HAD-1:0] had_picked;
  logic [N_HAD-1:0][TRK_IDX_W-1:0] had_owner;
  logic [N_HAD-1:0] had_picked_hold;
  logic [N_HAD-1:0][TRK_IDX_W-1:0] had_owner_hold;

  always_ff @(posedge clk) begin
    if (strobe[TRK_SPLIT_AT]) begin
      for (int t = 0; t < N_TRK; t++) begin
        trk_em_split[t] <= 1'b0;
        for (int e = 0; e < N_EM; e++) begin
          if (em_split[e] && em_track_r[e] == TRK_IDX_W'(t)) trk_em_split[t] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (strobe[OWNER_AT]) begin
      for (int h = 0; h < N_HAD; h++) begin
        had_picked[h] <= 1'b0;
        had_owner[h]  <= '0;
        for (int t = N_TRK - 1; t >= 0; t--) begin
          if (had_select[t] && had_select_cluster[t] == HAD_IDX_W'(h)) begin
            had_picked[h] <= 1'b1;
            had_owner[h]  <= TRK_IDX_W'(t);
          end
        end
      end
    end
    if (strobe[OWNER_HOLD_AT]) begin
      had_picked_hold <= had_picked;
      had_owner_hold  <= had_owner;
    end
  end

  // Track, EM and muon decisions
  // The object count of a track candidate is the home bit of the track plus that of its linked muon or EM cluster.
  // An absorbed hadronic cluster is added at the end.
  typedef struct packed {
    dpf_ctype_e [N_TRK-1:0] trk_ctype;
    logic [N_TRK-1:0][1:0] trk_nobj;
    logic [N_EM-1:0] em_photon;
    logic [N_EM-1:0][PT_W-1:0] em_pt;
    logic [N_MU-1:0] mu_free;
  } decision_t;

  decision_t decide_next;
  decision_t decision;
  decision_t decision_hold;

  always_comb begin
    for (int t = 0; t < N_TRK; t++) begin
      if (trk_mu_won[t]) begin
        decide_next.trk_ctype[t] = CT_MUON;
        decide_next.trk_nobj[t]  = 2'(middle_trk_home[t]) + 2'(trk_mu_home[t]);
      end else if (trk_em_won[t] && !trk_em_split[t]) begin
        decide_next.trk_ctype[t] = CT_ELECTRON;
        decide_next.trk_nobj[t]  = 2'(middle_trk_home[t]) + 2'(trk_em_home[t]);
      end else begin
        decide_next.trk_ctype[t] = CT_CHARGED;
        decide_next.trk_nobj[t]  = 2'(middle_trk_home[t]);
      end
    end
    for (int e = 0; e < N_EM; e++) begin
      decide_next.em_photon[e] = !em_win[e] || em_split[e];
      decide_next.em_pt[e] = em_split[e] ? em_excess[e][PT_W-1:0] : middle_em_pt[e];
    end
    decide_next.mu_free = ~mu_win;
  end

  always_ff @(posedge clk) begin
    if (strobe[DECIDE_AT]) decision <= decide_next;
    if (strobe[DECIDE_HOLD_AT]) decision_hold <= decision;
  end

  // Track pT per hadronic cluster, three tracks per cycle
  logic [STREAM_SLOTS-1:0] stream_select;
  logic [STREAM_SLOTS-1:0][HAD_IDX_W-1:0] stream_cluster;
  logic [STREAM_SLOTS-1:0][PT_W-1:0] stream_pt;
  logic [STEP_W-1:0] stream_step;

  logic [STREAM_TRACKS-1:0] pass_select;
  logic [STREAM_TRACKS-1:0][HAD_IDX_W-1:0] pass_cluster;
  logic [STREAM_TRACKS-1:0][PT_W-1:0] pass_pt;
  logic [N_HAD-1:0][PT_W:0] pair_sum;
  logic [N_HAD-1:0][PT_W-1:0] third;
  logic [N_HAD-1:0][PT_W+1:0] step_sum;
  logic [N_HAD-1:0][SUM_W-1:0] had_sum;

  always_comb begin
    stream_select = '0;
    stream_cluster = '0;
    stream_pt = '0;
    for (int t = 0; t < N_TRK; t++) begin
      stream_select[t] = had_select[t];
      stream_cluster[t] = had_select_cluster[t];
      stream_pt[t] = middle_trk_pt[t];
    end
    stream_step = '0;
    for (int q = 0; q < REGION_SLOT; q++) begin
      if (strobe[STREAM_AT+q]) stream_step |= STEP_W'(q);
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < STREAM_TRACKS; i++) begin
      pass_select[i] <= 1'b0;
      pass_cluster[i] <= '0;
      pass_pt[i] <= '0;
      for (int q = 0; q < REGION_SLOT; q++) begin
        if (stream_step == STEP_W'(q)) begin
          pass_select[i] <= stream_select[STREAM_TRACKS*q+i];
          pass_cluster[i] <= stream_cluster[STREAM_TRACKS*q+i];
          pass_pt[i] <= stream_pt[STREAM_TRACKS*q+i];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int h = 0; h < N_HAD; h++) begin
      logic [STREAM_TRACKS-1:0][PT_W-1:0] term;
      for (int i = 0; i < STREAM_TRACKS; i++) begin
        term[i] = (pass_select[i] && pass_cluster[i] == HAD_IDX_W'(h)) ? pass_pt[i] : '0;
      end
      pair_sum[h] <= {1'b0, term[0]} + {1'b0, term[1]};
      third[h] <= term[2];
      step_sum[h] <= {1'b0, pair_sum[h]} + (PT_W + 2)'(third[h]);
    end
  end

  always_ff @(posedge clk) begin
    if (|strobe[STREAM_AT+3+:REGION_SLOT]) begin
      for (int h = 0; h < N_HAD; h++) begin
        had_sum[h] <= (strobe[STREAM_AT+3] ? '0 : had_sum[h]) + SUM_W'(step_sum[h]);
      end
    end
  end

  // Hadronic excess and threshold
  logic [N_HAD-1:0][RES_IDX_W-1:0] had_index;
  logic [N_HAD-1:0][SUM_W:0] had_excess;
  logic [N_HAD-1:0][15:0] had_threshold;
  logic [N_HAD-1:0] had_neutral_r;
  logic [N_HAD-1:0] had_absorbed;
  logic [N_HAD-1:0][PT_W-1:0] had_pt_r;
  logic [N_TRK-1:0] trk_absorbs_home;

  always_ff @(posedge clk) begin
    if (strobe[HAD_INDEX_AT]) begin
      for (int h = 0; h < N_HAD; h++) had_index[h] <= res_index(late_had_pt[h], late_had_eta[h]);
    end
    if (strobe[HAD_EXCESS_AT]) begin
      for (int h = 0; h < N_HAD; h++) begin
        had_excess[h] <= (SUM_W + 1)'(late_had_pt[h]) - {1'b0, had_sum[h]};
        had_threshold[h] <= res_had[late_bank][had_index[h]];
      end
    end
  end

  // A cluster with no track keeps its own pT, which is what the excess holds when the sum is zero
  always_ff @(posedge clk) begin
    if (strobe[HAD_DECIDE_AT]) begin
      for (int h = 0; h < N_HAD; h++) begin
        logic above;
        above = $signed(had_excess[h]) > $signed((SUM_W + 1)'(had_threshold[h]));
        had_neutral_r[h] <= !had_picked_hold[h] || above;
        had_absorbed[h] <= had_picked_hold[h] && !above;
        had_pt_r[h] <= had_excess[h][PT_W-1:0];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (strobe[ABSORB_AT]) begin
      for (int t = 0; t < N_TRK; t++) begin
        trk_absorbs_home[t] <= 1'b0;
        for (int h = 0; h < N_HAD; h++) begin
          if (had_absorbed[h] && late_had_home[h] && had_owner_hold[h] == TRK_IDX_W'(t)) trk_absorbs_home[t] <= 1'b1;
        end
      end
    end
  end

  // Outputs, held over the assembly cycle
  always_comb begin
    trk_ctype = decision_hold.trk_ctype;
    for (int t = 0; t < N_TRK; t++) trk_nobj[t] = decision_hold.trk_nobj[t] + 2'(trk_absorbs_home[t]);
    em_photon = decision_hold.em_photon;
    em_pt = decision_hold.em_pt;
    mu_free = decision_hold.mu_free;
    had_neutral = had_neutral_r;
    had_pt = had_pt_r;
  end

endmodule
