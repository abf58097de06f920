// One pile-up weighting lane, taking a region record every 11 cycles and returning it exactly PUPPI_LAT later.
// Charged candidates are cut against the vertex as the record arrives. The neutrals are then scanned a group per
// cycle against every charged slot, and each group runs through the term units, the adder tree and the weight
// stages on a fixed schedule, so the results of a record land in the result array just before it leaves the ring.
module dpf_puppi_lane
  import dpf_pkg::*;
#(
    parameter int unsigned LANE   = 0,
    parameter int unsigned N_TRK  = 24,
    parameter int unsigned N_HAD  = 16,
    parameter int unsigned N_EM   = 12,
    parameter int unsigned N_MU   = 4,
    parameter int unsigned N_CAND = N_TRK + N_HAD + N_EM + N_MU
) (
    input logic clk,
    input logic rst,

    input dpf_cfg_t cfg_bank[2],
    input logic signed [Z0_W-1:0] vertex_z0,

    input logic in_valid,
    input logic in_last,
    input logic [REGION_W-1:0] in_region,
    input dpf_tag_t in_tag,
    input dpf_cand_t in_cand[N_CAND],
    input logic [COUNT_W-1:0] in_trunc,

    output logic out_valid,
    output logic out_last,
    output logic [REGION_W-1:0] out_region,
    output dpf_tag_t out_tag,
    output dpf_cand_t out_cand[N_CAND],
    output logic [COUNT_W-1:0] out_trunc,
    output logic [COUNT_W-1:0] out_pileup
);

  localparam int unsigned ACC_W = 54;
  localparam int unsigned N_NEU = N_HAD + N_EM;
  localparam int unsigned CPC = (N_NEU + REGION_SLOT - 1) / REGION_SLOT;
  localparam int unsigned GROUPS = (N_NEU + CPC - 1) / CPC;
  localparam int unsigned GROUP_W = $clog2(GROUPS);
  localparam int unsigned HOLDS = (PUPPI_LAT + REGION_SLOT - 1) / REGION_SLOT;

  // Stages counted from the first term stage of a group
  localparam int unsigned TERM_LAT = 6;
  localparam int unsigned SUM_STAGE = TERM_LAT + 2 * $clog2(N_TRK);
  localparam int unsigned WEIGHT_LAT = 10;
  localparam int unsigned RESULT_STAGE = PUPPI_LAT - REGION_SLOT - 3;
  localparam int unsigned PAD = RESULT_STAGE - SUM_STAGE - WEIGHT_LAT;

  // Record schedule, counted from the cycle after arrival
  localparam int unsigned CHARGED_COUNT_DELAY = PUPPI_LAT - 4;
  localparam int unsigned PILEUP_DELAY = PUPPI_LAT - 3;
  localparam int unsigned OUTPUT_DELAY = PUPPI_LAT - 2;

  // A scan must finish within one record period because the result array holds one record at a time
  if (GROUPS > REGION_SLOT - 1) begin : gen_groups_check
    $error("dpf_puppi_lane: %0d neutral groups do not fit in one record period", GROUPS);
  end
  if (SUM_STAGE + WEIGHT_LAT > RESULT_STAGE) begin : gen_latency_check
    $error("dpf_puppi_lane: pipeline is longer than PUPPI_LAT allows");
  end
  if (REGION_SLOT * (HOLDS - 1) > CHARGED_COUNT_DELAY || REGION_SLOT * HOLDS <= OUTPUT_DELAY) begin : gen_hold_check
    $error("dpf_puppi_lane: the last holding register does not cover the count and output cycles");
  end

  function automatic logic is_charged(input logic valid, input dpf_ctype_e ctype);
    return valid && (ctype == CT_CHARGED || ctype == CT_ELECTRON || ctype == CT_MUON);
  endfunction

  function automatic logic is_neutral(input logic valid, input dpf_ctype_e ctype);
    return valid && (ctype == CT_PHOTON || ctype == CT_NEUTRAL);
  endfunction

  // Regions past MAX_REGIONS read as zero
  function automatic logic [15:0] region_median(input dpf_region_cfg_t [MAX_REGIONS-1:0] regions,
                                                input logic [REGION_W-1:0] region);
    logic [15:0] result;
    result = '0;
    for (int r = 0; r < MAX_REGIONS; r++) begin
      if (region == REGION_W'(r)) result = regions[r].median;
    end
    return result;
  endfunction

  function automatic logic [15:0] region_inv_rms(input dpf_region_cfg_t [MAX_REGIONS-1:0] regions,
                                                 input logic [REGION_W-1:0] region);
    logic [15:0] result;
    result = '0;
    for (int r = 0; r < MAX_REGIONS; r++) begin
      if (region == REGION_W'(r)) result = regions[r].inv_rms;
    end
    return result;
  endfunction

  // Holding registers and delay line
  logic [OUTPUT_DELAY:0] record_delay;
  logic [HOLDS-1:0] hold_last;
  logic [HOLDS-1:0][REGION_W-1:0] hold_region;
  dpf_tag_t [HOLDS-1:0] hold_tag;
  logic [HOLDS-1:0][COUNT_W-1:0] hold_trunc;
  dpf_cand_t [HOLDS-1:0][N_CAND-1:0] hold_cand;

  // Vertex cut
  logic signed [Z0_W-1:0] vertex_q;
  logic signed [Z0_W-1:0] vertex_sel;
  logic [Z0_W-1:0] dz_cut;
  logic [N_TRK-1:0] charged_in;
  logic [N_TRK-1:0] cut;
  dpf_cand_t [N_CAND-1:0] cand_cut;

  // Working copy of the record being scanned
  logic work_bank;
  logic [REGION_W-1:0] work_region;
  logic [N_TRK-1:0][ETA_W-1:0] work_charged_eta;
  logic [N_TRK-1:0][PHI_W-1:0] work_charged_phi;
  logic [N_TRK-1:0][PT_W-1:0] work_charged_pt;
  logic [N_TRK-1:0] work_charged_use;
  logic [GROUPS*CPC-1:0][ETA_W-1:0] work_neutral_eta;
  logic [GROUPS*CPC-1:0][PHI_W-1:0] work_neutral_phi;
  logic [GROUPS*CPC-1:0][PT_W-1:0] work_neutral_pt;

  // Charged features
  logic [N_TRK-1:0][9:0] pt_mant_q;
  logic [N_TRK-1:0][4:0] pt_exp_q;
  logic [N_TRK-1:0] use_norm_q;
  logic [N_TRK-1:0][19:0] pt_square_q;
  logic [N_TRK-1:0][4:0] pt_exp_square_q;
  logic [N_TRK-1:0] use_square_q;
  logic [N_TRK-1:0][9:0] charged_mant;
  logic [N_TRK-1:0][5:0] charged_exp;
  logic [N_TRK-1:0] charged_use;

  // Scan and group tokens
  logic scan_active;
  logic [GROUP_W-1:0] scan_group;
  logic [CPC-1:0][ETA_W-1:0] select_eta;
  logic [CPC-1:0][PHI_W-1:0] select_phi;
  logic [CPC-1:0][PT_W-1:0] select_pt;
  logic [RESULT_STAGE:0] token_valid;
  logic [RESULT_STAGE:0][GROUP_W-1:0] token_group;
  logic [RESULT_STAGE:0] token_bank;
  logic [RESULT_STAGE:0][REGION_W-1:0] token_region;

  // Per-stage configuration
  logic [CONE_W-1:0] cone_pu;
  logic [CONE_W-1:0] dr2_min;
  logic signed [15:0] alpha_floor;
  logic signed [15:0] median;
  logic [15:0] inv_rms;
  logic [WEIGHT_ENTRIES-1:0][WEIGHT_W-1:0] weight;
  logic [PT_W-1:0] min_wpt;

  // Results
  logic [PT_W-1:0] group_pt[CPC];
  logic [CPC-1:0] group_removed;
  logic [N_NEU-1:0][PT_W-1:0] result_pt;
  logic [N_NEU-1:0] result_removed;
  logic [COUNT_W-1:0] charged_count;
  logic [COUNT_W-1:0] charged_count_q;
  logic [COUNT_W-1:0] neutral_count;
  logic [COUNT_W-1:0] pileup_q;

  // Vertex, taken with the lane's first region of the event
  assign vertex_sel = in_region == REGION_W'(LANE) ? vertex_z0 : vertex_q;

  always_ff @(posedge clk) begin
    if (in_valid && in_region == REGION_W'(LANE)) vertex_q <= vertex_z0;
  end

  // Charged z0 cut
  assign dz_cut = cfg_bank[in_tag.bank].dz_cut;

  always_comb begin
    logic signed [Z0_W:0] dz;
    logic [Z0_W:0] dz_abs;
    for (int c = 0; c < N_TRK; c++) begin
      charged_in[c] = is_charged(in_cand[c].valid, in_cand[c].ctype);
      dz = {in_cand[c].z0[Z0_W-1], in_cand[c].z0} - {vertex_sel[Z0_W-1], vertex_sel};
      dz_abs = dz < 0 ? -dz : dz;
      cut[c] = charged_in[c] && dz_abs > {1'b0, dz_cut};
    end
    for (int c = 0; c < N_CAND; c++) begin
      cand_cut[c] = in_cand[c];
      if (c < N_TRK && cut[c]) cand_cut[c].removed = 1'b1;
    end
  end

  // Holding registers, one hop every record period
  always_ff @(posedge clk) begin
    if (in_valid) begin
      hold_last[0] <= in_last;
      hold_region[0] <= in_region;
      hold_tag[0] <= in_tag;
      hold_trunc[0] <= in_trunc;
      hold_cand[0] <= cand_cut;
    end
    for (int i = 1; i < HOLDS; i++) begin
      if (record_delay[REGION_SLOT*i-1]) begin
        hold_last[i] <= hold_last[i-1];
        hold_region[i] <= hold_region[i-1];
        hold_tag[i] <= hold_tag[i-1];
        hold_trunc[i] <= hold_trunc[i-1];
        hold_cand[i] <= hold_cand[i-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      record_delay <= '0;
    end else begin
      record_delay <= {record_delay[OUTPUT_DELAY-1:0], in_valid};
    end
  end

  // Working copy
  always_ff @(posedge clk) begin
    if (in_valid) begin
      work_bank   <= in_tag.bank;
      work_region <= in_region;
      for (int c = 0; c < N_TRK; c++) begin
        work_charged_eta[c] <= in_cand[c].eta;
        work_charged_phi[c] <= in_cand[c].phi;
        work_charged_pt[c]  <= in_cand[c].pt;
        work_charged_use[c] <= charged_in[c] && !cut[c] && in_cand[c].pt != '0;
      end
      for (int n = 0; n < GROUPS * CPC; n++) begin
        if (n < N_NEU) begin
          work_neutral_eta[n] <= in_cand[N_TRK+n].eta;
          work_neutral_phi[n] <= in_cand[N_TRK+n].phi;
          work_neutral_pt[n]  <= in_cand[N_TRK+n].pt;
        end else begin
          work_neutral_eta[n] <= '0;
          work_neutral_phi[n] <= '0;
          work_neutral_pt[n]  <= '0;
        end
      end
    end
  end

  // Charged pT normalized
  always_ff @(posedge clk) begin
    for (int c = 0; c < N_TRK; c++) begin
      logic [3:0] lead;
      logic [PT_W-1:0] shifted;
      lead = '0;
      for (int i = 0; i < PT_W; i++) begin
        if (work_charged_pt[c][i]) lead = 4'(i);
      end
      shifted = work_charged_pt[c] << (4'(PT_W - 1) - lead);
      pt_mant_q[c] <= 10'(shifted >> (PT_W - 10));
      pt_exp_q[c]  <= $signed({1'b0, lead}) - 5'sd9;
    end
    use_norm_q <= work_charged_use;
  end

  // Charged pT squared
  always_ff @(posedge clk) begin
    for (int c = 0; c < N_TRK; c++) begin
      pt_square_q[c] <= pt_mant_q[c] * pt_mant_q[c];
      pt_exp_square_q[c] <= pt_exp_q[c];
    end
    use_square_q <= use_norm_q;
  end

  // Square normalized, exponent of pT^2
  always_ff @(posedge clk) begin
    for (int c = 0; c < N_TRK; c++) begin
      charged_mant[c] <= pt_square_q[c][19] ? pt_square_q[c][19:10] : pt_square_q[c][18:9];
      charged_exp[c]  <= (pt_square_q[c][19] ? 6'sd10 : 6'sd9) + 6'(pt_exp_square_q[c] * 2);
    end
    charged_use <= use_square_q;
  end

  // Scan control
  always_ff @(posedge clk) begin
    if (rst) begin
      scan_active <= 1'b0;
      scan_group  <= '0;
    end else if (in_valid) begin
      scan_active <= 1'b1;
      scan_group  <= '0;
    end else if (scan_active) begin
      if (scan_group == GROUP_W'(GROUPS - 1)) begin
        scan_active <= 1'b0;
      end else begin
        scan_group <= scan_group + 1'b1;
      end
    end
  end

  // Group select
  always_ff @(posedge clk) begin
    for (int j = 0; j < CPC; j++) begin
      select_eta[j] <= work_neutral_eta[scan_group*CPC+j];
      select_phi[j] <= work_neutral_phi[scan_group*CPC+j];
      select_pt[j]  <= work_neutral_pt[scan_group*CPC+j];
    end
  end

  // Group tokens
  always_ff @(posedge clk) begin
    if (rst) begin
      token_valid <= '0;
    end else begin
      token_valid <= {token_valid[RESULT_STAGE-1:0], scan_active};
    end
  end

  always_ff @(posedge clk) begin
    token_group[0]  <= scan_group;
    token_bank[0]   <= work_bank;
    token_region[0] <= work_region;
    for (int s = 1; s <= RESULT_STAGE; s++) begin
      token_group[s]  <= token_group[s-1];
      token_bank[s]   <= token_bank[s-1];
      token_region[s] <= token_region[s-1];
    end
  end

  // Configuration of the event at each stage
  // The cone settings reach every term unit, so we select them a stage early into flops and each term unit
  // registers its own copy. Taken straight from the bank select, the wide fan-out missed the clock.
  always_ff @(posedge clk) begin
    cone_pu <= cfg_bank[token_bank[0]].cone_pu;
    dr2_min <= cfg_bank[token_bank[0]].dr2_min;
  end

  assign alpha_floor = cfg_bank[token_bank[SUM_STAGE+3]].alpha_floor;
  assign median = region_median(cfg_bank[token_bank[SUM_STAGE+4]].region, token_region[SUM_STAGE+4]);
  assign inv_rms = region_inv_rms(cfg_bank[token_bank[SUM_STAGE+5]].region, token_region[SUM_STAGE+5]);
  assign weight = cfg_bank[token_bank[SUM_STAGE+7]].weight;
  assign min_wpt = cfg_bank[token_bank[SUM_STAGE+9]].min_wpt;

  // Neutral datapaths
  for (genvar j = 0; j < CPC; j++) begin : gen_neutral
    logic [ACC_W-1:0] term[N_TRK];
    logic [ACC_W-1:0] sum;
    logic [SUM_STAGE+7:0][PT_W-1:0] pt_delay;
    logic [PT_W-1:0] weighted_pt;
    logic removed;

    for (genvar c = 0; c < N_TRK; c++) begin : gen_term
      dpf_puppi_term #(
          .ACC_W(ACC_W)
      ) u_term (
          .clk(clk),
          .neutral_eta(select_eta[j]),
          .neutral_phi(select_phi[j]),
          .charged_eta(work_charged_eta[c]),
          .charged_phi(work_charged_phi[c]),
          .cone_pu(cone_pu),
          .dr2_min(dr2_min),
          .charged_use(charged_use[c]),
          .charged_mant(charged_mant[c]),
          .charged_exp(charged_exp[c]),
          .term(term[c])
      );
    end

    dpf_puppi_sum #(
        .N(N_TRK),
        .ACC_W(ACC_W)
    ) u_sum (
        .clk (clk),
        .term(term),
        .sum (sum)
    );

    always_ff @(posedge clk) begin
      pt_delay[0] <= select_pt[j];
      for (int s = 1; s < SUM_STAGE + 8; s++) begin
        pt_delay[s] <= pt_delay[s-1];
      end
    end

    dpf_puppi_weight #(
        .ACC_W(ACC_W)
    ) u_weight (
        .clk(clk),
        .sum(sum),
        .alpha_floor(alpha_floor),
        .median(median),
        .inv_rms(inv_rms),
        .weight(weight),
        .pt(pt_delay[SUM_STAGE+7]),
        .min_wpt(min_wpt),
        .weighted_pt(weighted_pt),
        .removed(removed)
    );

    // Padding to the fixed result stage
    if (PAD == 0) begin : gen_no_pad
      assign group_pt[j] = weighted_pt;
      assign group_removed[j] = removed;
    end else begin : gen_pad
      logic [PAD-1:0][PT_W-1:0] pad_pt;
      logic [PAD-1:0] pad_removed;

      always_ff @(posedge clk) begin
        pad_pt[0] <= weighted_pt;
        pad_removed[0] <= removed;
        for (int s = 1; s < PAD; s++) begin
          pad_pt[s] <= pad_pt[s-1];
          pad_removed[s] <= pad_removed[s-1];
        end
      end

      assign group_pt[j] = pad_pt[PAD-1];
      assign group_removed[j] = pad_removed[PAD-1];
    end
  end

  // Result array
  always_ff @(posedge clk) begin
    for (int n = 0; n < N_NEU; n++) begin
      if (token_valid[RESULT_STAGE] && token_group[RESULT_STAGE] == GROUP_W'(n / CPC)) begin
        result_pt[n] <= group_pt[n%CPC];
        result_removed[n] <= group_removed[n%CPC];
      end
    end
  end

  // Pile-up removals of the record
  always_comb begin
    charged_count = '0;
    for (int c = 0; c < N_TRK; c++) begin
      if (is_charged(
              hold_cand[HOLDS-1][c].valid, hold_cand[HOLDS-1][c].ctype
          ) && hold_cand[HOLDS-1][c].removed && !hold_cand[HOLDS-1][c].halo) begin
        charged_count = charged_count + COUNT_W'(hold_cand[HOLDS-1][c].nobj);
      end
    end
    neutral_count = '0;
    for (int n = 0; n < N_NEU; n++) begin
      if (is_neutral(hold_cand[HOLDS-1][N_TRK+n].valid, hold_cand[HOLDS-1][N_TRK+n].ctype) && result_removed[n] &&
          !hold_cand[HOLDS-1][N_TRK+n].halo) begin
        neutral_count = neutral_count + COUNT_W'(hold_cand[HOLDS-1][N_TRK+n].nobj);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (record_delay[CHARGED_COUNT_DELAY]) charged_count_q <= charged_count;
    if (record_delay[PILEUP_DELAY]) pileup_q <= charged_count_q + neutral_count;
  end

  // Output record
  always_ff @(posedge clk) begin
    if (rst) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= record_delay[OUTPUT_DELAY];
    end
  end

  always_ff @(posedge clk) begin
    if (record_delay[OUTPUT_DELAY]) begin
      out_last <= hold_last[HOLDS-1];
      out_region <= hold_region[HOLDS-1];
      out_tag <= hold_tag[HOLDS-1];
      out_trunc <= hold_trunc[HOLDS-1];
      out_pileup <= pileup_q;
      for (int c = 0; c < N_CAND; c++) begin
        out_cand[c] <= hold_cand[HOLDS-1][c];
        if (c >= N_TRK && c < N_TRK + N_NEU && is_neutral(
                hold_cand[HOLDS-1][c].valid, hold_cand[HOLDS-1][c].ctype
            )) begin
          out_cand[c].pt <= result_pt[c-N_TRK];
          out_cand[c].removed <= result_removed[c-N_TRK];
        end
      end
    end
  end

endmodule
