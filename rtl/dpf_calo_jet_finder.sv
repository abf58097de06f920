// Jet seeds, pile-up subtraction and calibration for every centre row of the row stream.
// We work separably. Each new row is reduced along phi as it enters (9-tower sums and maxima, 3-tower strips per
// core column) and kept in a shift register that follows the window. The seed test runs on all core columns of the
// centre row at once, and one shared lane then sums the 15 kept rows of each seed along eta, subtracts the pile-up
// and calibrates, one seed per cycle. A row carries at most two seeds and leaves the window two cycles after it
// arrived, so the lane takes the second seed in the row's next cycle, reading the kept rows one place further on.
module dpf_calo_jet_finder
  import dpf_base_pkg::*;
  import dpf_calo_pkg::*;
#(
    parameter int unsigned N_ETA  = 32,
    parameter int unsigned N_CORE = 8
) (
    input logic clk,
    input logic rst,

    dpf_calo_window_if.sink window,
    dpf_calo_cfg_if.sink cfg,

    // Core tower totals of each new row
    output logic row_valid,
    output logic row_live,
    output logic row_bank,
    output logic [ROW_SLOT_W-1:0] row_slot,
    output logic [N_CORE-1:0][TOTAL_W-1:0] row_total,
    output logic [N_CORE-1:0] row_sat,

    // One cycle per seed, and one after the centre passes slot 32
    output logic jet_valid,
    output logic jet_kept,
    output logic [63:0] jet_word,
    output logic [ETA_BIN_W-1:0] jet_bin,
    output logic [RING_W-1:0] jet_ring,
    output logic jet_bank,
    output logic event_end
);

  localparam int unsigned COLUMNS = N_CORE + 2 * HALO;
  localparam int unsigned HALF_ETA = N_ETA / 2;
  localparam int unsigned KEPT_ROWS = WINDOW_ROWS + 1;
  localparam int unsigned CENTRE = JET_LAG;
  localparam int unsigned CORE_ROWS = 2 * JET_RADIUS + 1;
  localparam int unsigned STRIP_ROWS = STRIP_OUTER - JET_RADIUS;
  localparam int unsigned FIRST_CORE_ROW = CENTRE - JET_RADIUS;
  localparam int unsigned FIRST_LOW_ROW = CENTRE + JET_RADIUS + 1;
  localparam int unsigned COLUMN_W = $clog2(N_CORE);
  localparam int unsigned ROW_SUM_W = TOTAL_W + 4;
  localparam int unsigned STRIP_ROW_W = TOTAL_W + 2;
  localparam int unsigned STRIP_W = TOTAL_W + 5;
  localparam int unsigned PRODUCT_W = SUM9_W + CALIB_W;
  localparam int unsigned ROUNDED_W = PRODUCT_W - CALIB_SHIFT;
  localparam int unsigned TREE_LEVELS = $clog2(CORE_ROWS);
  localparam int unsigned STAGE_SUBTRACTED = 7;
  localparam int unsigned STAGE_PRODUCT = 9;
  localparam int unsigned LANE_STAGES = 12;
  localparam int unsigned LAST = LANE_STAGES - 1;
  localparam logic [ROW_SLOT_W-1:0] END_SLOT = ROW_SLOT_W'(ROW_SLOTS - 1);
  localparam logic [PT_W-1:0] PT_SATURATED = '1;

  if (N_CORE != 4 && N_CORE != 8) begin : gen_core_check
    $error("dpf_calo_jet_finder: N_CORE must be 4 or 8");
  end

  typedef struct packed {
    logic live;
    logic parity;
    logic bank;
    logic [ROW_SLOT_W-1:0] slot;
  } tag_t;

  // One core column of a kept row, reduced along phi
  typedef struct packed {
    logic [TOTAL_W-1:0] total;
    logic [TOTAL_W-1:0] left_max;
    logic [TOTAL_W-1:0] right_max;
    logic [TOTAL_W-1:0] window_max;
    logic [ROW_SUM_W-1:0] window_sum;
    logic window_sat;
    logic [STRIP_ROW_W-1:0] strip_left;
    logic [STRIP_ROW_W-1:0] strip_right;
  } column_t;

  typedef logic [CORE_ROWS-1:0][SUM9_W-1:0] terms_t;

  function automatic logic [TOTAL_W-1:0] larger(input logic [TOTAL_W-1:0] a, input logic [TOTAL_W-1:0] b);
    return (a > b) ? a : b;
  endfunction

  // One adder level: neighbouring terms added, an odd last term passed on
  function automatic terms_t add_pairs(input terms_t terms, input int unsigned count);
    terms_t sums;
    sums = '0;
    for (int unsigned k = 0; 2 * k < count; k++) begin
      sums[k] = (2 * k + 1 < count) ? terms[2*k] + terms[2*k+1] : terms[2*k];
    end
    return sums;
  endfunction

  // Row entry
  logic [3:0] entry_q;
  tag_t entry_tag_q[4];
  logic [COLUMNS-1:0][TOTAL_W-1:0] total_q;
  logic [COLUMNS-1:0] sat_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      entry_q <= '0;
    end else begin
      entry_q <= {entry_q[2:0], window.shift};
    end
  end

  always_ff @(posedge clk) begin
    entry_tag_q[0] <= '{
        live: window.rows[0].live,
        parity: window.rows[0].parity,
        bank: window.rows[0].bank,
        slot: window.rows[0].slot
    };
    for (int unsigned s = 1; s < 4; s++) begin
      entry_tag_q[s] <= entry_tag_q[s-1];
    end
    for (int unsigned col = 0; col < COLUMNS; col++) begin
      total_q[col] <= TOTAL_W'(window.rows[0].towers[col].ecal) + TOTAL_W'(window.rows[0].towers[col].hcal);
      sat_q[col]   <= window.rows[0].towers[col].sat_e | window.rows[0].towers[col].sat_h;
    end
  end

  assign row_valid = entry_q[0];
  assign row_live  = entry_tag_q[0].live;
  assign row_bank  = entry_tag_q[0].bank;
  assign row_slot  = entry_tag_q[0].slot;

  always_comb begin
    for (int unsigned j = 0; j < N_CORE; j++) begin
      row_total[j] = total_q[HALO+j];
      row_sat[j]   = sat_q[HALO+j];
    end
  end

  // Pairs along phi
  logic [COLUMNS-2:0][TOTAL_W:0] pair_sum_q;
  logic [COLUMNS-2:0][TOTAL_W-1:0] pair_max_q;
  logic [COLUMNS-1:0][TOTAL_W-1:0] total2_q;
  logic [N_CORE-1:0] window_sat2_q;

  always_ff @(posedge clk) begin
    for (int unsigned col = 0; col + 1 < COLUMNS; col++) begin
      pair_sum_q[col] <= (TOTAL_W + 1)'(total_q[col]) + (TOTAL_W + 1)'(total_q[col+1]);
      pair_max_q[col] <= larger(total_q[col], total_q[col+1]);
    end
    total2_q <= total_q;
    for (int unsigned j = 0; j < N_CORE; j++) begin
      window_sat2_q[j] <= |sat_q[HALO+j-JET_RADIUS+:CORE_ROWS];
    end
  end

  // Triples and half-window maxima
  logic [COLUMNS-3:0][STRIP_ROW_W-1:0] triple_q;
  logic [N_CORE-1:0][TOTAL_W-1:0] left3_q;
  logic [N_CORE-1:0][TOTAL_W-1:0] right3_q;
  logic [N_CORE-1:0][TOTAL_W-1:0] total3_q;
  logic [N_CORE-1:0] window_sat3_q;

  always_ff @(posedge clk) begin
    for (int unsigned col = 0; col + 2 < COLUMNS; col++) begin
      triple_q[col] <= STRIP_ROW_W'(pair_sum_q[col]) + STRIP_ROW_W'(total2_q[col+2]);
    end
    for (int unsigned j = 0; j < N_CORE; j++) begin
      left3_q[j]  <= larger(pair_max_q[HALO+j-4], pair_max_q[HALO+j-2]);
      right3_q[j] <= larger(pair_max_q[HALO+j+1], pair_max_q[HALO+j+3]);
      total3_q[j] <= total2_q[HALO+j];
    end
    window_sat3_q <= window_sat2_q;
  end

  // Six of the nine, the 9-tower maximum and the phi strips
  logic [N_CORE-1:0][ROW_SUM_W-1:0] six_q;
  logic [N_CORE-1:0][STRIP_ROW_W-1:0] upper_q;
  logic [N_CORE-1:0][TOTAL_W-1:0] total4_q;
  logic [N_CORE-1:0][TOTAL_W-1:0] left4_q;
  logic [N_CORE-1:0][TOTAL_W-1:0] right4_q;
  logic [N_CORE-1:0][TOTAL_W-1:0] window_max4_q;
  logic [N_CORE-1:0] window_sat4_q;
  logic [N_CORE-1:0][STRIP_ROW_W-1:0] strip_left4_q;
  logic [N_CORE-1:0][STRIP_ROW_W-1:0] strip_right4_q;

  always_ff @(posedge clk) begin
    for (int unsigned j = 0; j < N_CORE; j++) begin
      six_q[j] <= ROW_SUM_W'(triple_q[HALO+j-4]) + ROW_SUM_W'(triple_q[HALO+j-1]);
      upper_q[j] <= triple_q[HALO+j+2];
      window_max4_q[j] <= larger(total3_q[j], larger(left3_q[j], right3_q[j]));
      strip_left4_q[j] <= triple_q[HALO+j-STRIP_OUTER];
      strip_right4_q[j] <= triple_q[HALO+j+JET_RADIUS+1];
    end
    total4_q <= total3_q;
    left4_q <= left3_q;
    right4_q <= right3_q;
    window_sat4_q <= window_sat3_q;
  end

  // Kept rows, kept[0] the newest
  column_t [N_CORE-1:0] entry_column;
  column_t [KEPT_ROWS-1:0][N_CORE-1:0] kept_q;
  tag_t [KEPT_ROWS-1:0] kept_tag_q;
  logic kept_new_q;

  always_comb begin
    for (int unsigned j = 0; j < N_CORE; j++) begin
      entry_column[j] = '{
          total: total4_q[j],
          left_max: left4_q[j],
          right_max: right4_q[j],
          window_max: window_max4_q[j],
          window_sum: six_q[j] + ROW_SUM_W'(upper_q[j]),
          window_sat: window_sat4_q[j],
          strip_left: strip_left4_q[j],
          strip_right: strip_right4_q[j]
      };
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      kept_new_q <= 1'b0;
      kept_tag_q <= '0;
    end else begin
      kept_new_q <= entry_q[3];
      if (entry_q[3]) begin
        kept_tag_q[0] <= entry_tag_q[3];
        for (int unsigned r = 1; r < KEPT_ROWS; r++) begin
          kept_tag_q[r] <= kept_tag_q[r-1];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (entry_q[3]) begin
      kept_q[0] <= entry_column;
      for (int unsigned r = 1; r < KEPT_ROWS; r++) begin
        kept_q[r] <= kept_q[r-1];
      end
    end
  end

  // Seed test on the centre row
  // Rows of another event or outside the grid read as zero, so the test against an earlier row still needs T > 0.
  logic centre_live;
  logic centre_parity;
  logic centre_bank;
  logic [N_CORE-1:0] seed;
  logic [WINDOW_ROWS-1:0] same_event;

  always_comb begin
    centre_live   = kept_tag_q[CENTRE].live;
    centre_parity = kept_tag_q[CENTRE].parity;
    centre_bank   = kept_tag_q[CENTRE].bank;
    for (int unsigned r = 0; r < WINDOW_ROWS; r++) begin
      same_event[r] = kept_tag_q[r].live && kept_tag_q[r].parity == centre_parity;
    end
    for (int unsigned j = 0; j < N_CORE; j++) begin
      logic [TOTAL_W-1:0] value;
      value = kept_q[CENTRE][j].total;
      seed[j] = centre_live && value >= cfg.bank[centre_bank].jet_seed_thr && value > kept_q[CENTRE][j].left_max &&
          value >= kept_q[CENTRE][j].right_max;
      for (int unsigned d = 1; d <= JET_RADIUS; d++) begin
        logic [TOTAL_W-1:0] later;
        logic [TOTAL_W-1:0] earlier;
        later   = same_event[CENTRE-d] ? kept_q[CENTRE-d][j].window_max : '0;
        earlier = same_event[CENTRE+d] ? kept_q[CENTRE+d][j].window_max : '0;
        seed[j] = seed[j] && value >= later && value > earlier;
      end
    end
  end

  // First and last seed of the row
  logic [COLUMN_W-1:0] first_column;
  logic [COLUMN_W-1:0] second_column;
  logic [COLUMN_W-1:0] first_column_q;
  logic [COLUMN_W-1:0] second_column_q;
  logic any_seed_q;
  logic two_seeds_q;

  always_comb begin
    first_column  = '0;
    second_column = '0;
    for (int j = int'(N_CORE) - 1; j >= 0; j--) begin
      if (seed[j]) first_column = COLUMN_W'(j);
    end
    for (int unsigned j = 0; j < N_CORE; j++) begin
      if (seed[j]) second_column = COLUMN_W'(j);
    end
  end

  always_ff @(posedge clk) begin
    if (kept_new_q) begin
      first_column_q <= first_column;
      second_column_q <= second_column;
      any_seed_q <= |seed;
      two_seeds_q <= first_column != second_column;
    end
  end

  // Lane slots: the first seed of a row in the cycle after the seed test, the second one cycle later
  logic pick_first_q;
  logic pick_second_q;
  logic lane_start;
  logic lane_end;
  logic lane_shifted;
  logic [COLUMN_W-1:0] lane_column;

  always_ff @(posedge clk) begin
    if (rst) begin
      pick_first_q  <= 1'b0;
      pick_second_q <= 1'b0;
    end else begin
      pick_first_q  <= kept_new_q;
      pick_second_q <= pick_first_q;
    end
  end

  always_comb begin
    lane_start = pick_first_q ? any_seed_q : pick_second_q && two_seeds_q;
    lane_end = pick_first_q && kept_tag_q[CENTRE].slot == END_SLOT;
    lane_shifted = pick_second_q && kept_new_q;
    lane_column = pick_first_q ? first_column_q : second_column_q;
  end

  // Lane metadata, one entry per stage
  logic [LANE_STAGES-1:0] lane_valid_q;
  logic [LANE_STAGES-1:0] lane_end_q;
  tag_t lane_tag_q[LANE_STAGES];
  logic [COLUMN_W-1:0] lane_column_q[LANE_STAGES];
  logic [ETA_BIN_W-1:0] lane_bin_q[LANE_STAGES];
  logic lane_sat_q[LANE_STAGES];

  // Window of the seed, in kept-row order
  column_t window_column[WINDOW_ROWS];
  tag_t [WINDOW_ROWS-1:0] window_tag;
  logic [WINDOW_ROWS-1:0] window_keep;
  logic [WINDOW_ROWS-1:0][ROW_SUM_W-1:0] sum_term;
  logic [CORE_ROWS-1:0][STRIP_ROW_W-1:0] left_term;
  logic [CORE_ROWS-1:0][STRIP_ROW_W-1:0] right_term;
  logic [CORE_ROWS-1:0] sat_term;
  terms_t raw_terms;
  terms_t left_terms;
  terms_t right_terms;
  terms_t high_terms;
  terms_t low_terms;

  always_comb begin
    for (int unsigned r = 0; r < WINDOW_ROWS; r++) begin
      window_column[r] = lane_shifted ? kept_q[r+1][lane_column] : kept_q[r][lane_column];
      window_tag[r] = lane_shifted ? kept_tag_q[r+1] : kept_tag_q[r];
    end
    for (int unsigned r = 0; r < WINDOW_ROWS; r++) begin
      window_keep[r] = window_tag[r].live && window_tag[r].parity == window_tag[CENTRE].parity;
      sum_term[r] = window_keep[r] ? window_column[r].window_sum : '0;
    end
    raw_terms   = '0;
    left_terms  = '0;
    right_terms = '0;
    high_terms  = '0;
    low_terms   = '0;
    for (int unsigned d = 0; d < CORE_ROWS; d++) begin
      left_term[d] = window_keep[FIRST_CORE_ROW+d] ? window_column[FIRST_CORE_ROW+d].strip_left : '0;
      right_term[d] = window_keep[FIRST_CORE_ROW+d] ? window_column[FIRST_CORE_ROW+d].strip_right : '0;
      sat_term[d] = window_keep[FIRST_CORE_ROW+d] && window_column[FIRST_CORE_ROW+d].window_sat;
      raw_terms[d] = SUM9_W'(sum_term[FIRST_CORE_ROW+d]);
      left_terms[d] = SUM9_W'(left_term[d]);
      right_terms[d] = SUM9_W'(right_term[d]);
    end
    for (int unsigned d = 0; d < STRIP_ROWS; d++) begin
      high_terms[d] = SUM9_W'(sum_term[d]);
      low_terms[d]  = SUM9_W'(sum_term[FIRST_LOW_ROW+d]);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      lane_valid_q <= '0;
      lane_end_q   <= '0;
    end else begin
      lane_valid_q <= {lane_valid_q[LANE_STAGES-2:0], lane_start};
      lane_end_q   <= {lane_end_q[LANE_STAGES-2:0], lane_end};
    end
  end

  always_ff @(posedge clk) begin
    lane_tag_q[0] <= window_tag[CENTRE];
    lane_column_q[0] <= lane_column;
    lane_bin_q[0] <= dpf_calo_eta_bin(N_ETA, 32'(window_tag[CENTRE].slot));
    lane_sat_q[0] <= |sat_term;
    for (int unsigned s = 1; s < LANE_STAGES; s++) begin
      lane_tag_q[s] <= lane_tag_q[s-1];
      lane_column_q[s] <= lane_column_q[s-1];
      lane_bin_q[s] <= lane_bin_q[s-1];
      lane_sat_q[s] <= lane_sat_q[s-1];
    end
  end

  // Sums along eta, one adder level per stage
  terms_t raw_tree_q  [TREE_LEVELS];
  terms_t left_tree_q [TREE_LEVELS];
  terms_t right_tree_q[TREE_LEVELS];
  terms_t high_tree_q [TREE_LEVELS];
  terms_t low_tree_q  [TREE_LEVELS];

  always_ff @(posedge clk) begin
    raw_tree_q[0]   <= add_pairs(raw_terms, CORE_ROWS);
    left_tree_q[0]  <= add_pairs(left_terms, CORE_ROWS);
    right_tree_q[0] <= add_pairs(right_terms, CORE_ROWS);
    high_tree_q[0]  <= add_pairs(high_terms, STRIP_ROWS);
    low_tree_q[0]   <= add_pairs(low_terms, STRIP_ROWS);
    for (int unsigned level = 1; level < TREE_LEVELS; level++) begin
      raw_tree_q[level]   <= add_pairs(raw_tree_q[level-1], (CORE_ROWS + (1 << level) - 1) >> level);
      left_tree_q[level]  <= add_pairs(left_tree_q[level-1], (CORE_ROWS + (1 << level) - 1) >> level);
      right_tree_q[level] <= add_pairs(right_tree_q[level-1], (CORE_ROWS + (1 << level) - 1) >> level);
      high_tree_q[level]  <= add_pairs(high_tree_q[level-1], (STRIP_ROWS + (1 << level) - 1) >> level);
      low_tree_q[level]   <= add_pairs(low_tree_q[level-1], (STRIP_ROWS + (1 << level) - 1) >> level);
    end
  end

  // Pile-up from the four strips
  logic [SUM9_W-1:0] raw;
  logic [3:0][STRIP_W-1:0] strip;
  logic [STRIP_W:0] vertical_q;
  logic [STRIP_W:0] horizontal_q;
  logic [3:0][STRIP_W-1:0] strip_q;
  logic [3:0] largest;
  logic [3:0] largest_q;
  logic [SUM9_W-1:0] raw4_q;

  assign raw = raw_tree_q[TREE_LEVELS-1][0];
  assign strip[0] = STRIP_W'(high_tree_q[TREE_LEVELS-1][0]);
  assign strip[1] = STRIP_W'(low_tree_q[TREE_LEVELS-1][0]);
  assign strip[2] = STRIP_W'(left_tree_q[TREE_LEVELS-1][0]);
  assign strip[3] = STRIP_W'(right_tree_q[TREE_LEVELS-1][0]);

  always_ff @(posedge clk) begin
    vertical_q <= (STRIP_W + 1)'(strip[0]) + (STRIP_W + 1)'(strip[1]);
    horizontal_q <= (STRIP_W + 1)'(strip[2]) + (STRIP_W + 1)'(strip[3]);
    strip_q <= strip;
    raw4_q <= raw;
    largest_q <= largest;
  end

  // Strip a is taken when it beats every earlier strip and ties or beats every later one
  logic [3:0][3:0] not_below;

  always_comb begin
    not_below = '0;
    for (int unsigned a = 0; a < 4; a++) begin
      for (int unsigned b = a + 1; b < 4; b++) begin
        not_below[a][b] = strip[a] >= strip[b];
      end
    end
    for (int unsigned a = 0; a < 4; a++) begin
      largest[a] = 1'b1;
      for (int unsigned b = 0; b < 4; b++) begin
        if (b < a) largest[a] = largest[a] && !not_below[b][a];
        if (b > a) largest[a] = largest[a] && not_below[a][b];
      end
    end
  end

  logic [ SUM9_W-1:0] strips_total_q;
  logic [STRIP_W-1:0] strip_max_q;
  logic [ SUM9_W-1:0] raw5_q;

  always_ff @(posedge clk) begin
    strips_total_q <= SUM9_W'(vertical_q) + SUM9_W'(horizontal_q);
    strip_max_q <= '0;
    for (int unsigned a = 0; a < 4; a++) begin
      if (largest_q[a]) strip_max_q <= strip_q[a];
    end
    raw5_q <= raw4_q;
  end

  logic [SUM9_W-1:0] pileup_q;
  logic [SUM9_W-1:0] raw6_q;

  always_ff @(posedge clk) begin
    pileup_q <= strips_total_q - SUM9_W'(strip_max_q);
    raw6_q   <= raw5_q;
  end

  logic [  SUM9_W:0] difference;
  logic [SUM9_W-1:0] subtracted_q;

  assign difference = {1'b0, raw6_q} - {1'b0, pileup_q};

  always_ff @(posedge clk) begin
    subtracted_q <= difference[SUM9_W] ? '0 : difference[SUM9_W-1:0];
  end

  // Et bin and calibration
  logic [ET_BINS-1:0][CALIB_W-1:0] calib_row;
  logic [ET_BIN_W-1:0] et_bin;
  logic [CALIB_W-1:0] calib_q;
  logic [SUM9_W-1:0] subtracted8_q;

  always_comb begin
    calib_row = cfg.bank[lane_tag_q[STAGE_SUBTRACTED].bank].calib[lane_bin_q[STAGE_SUBTRACTED]];
    et_bin = '0;
    for (int unsigned k = 0; k < ET_EDGES; k++) begin
      et_bin = et_bin + ET_BIN_W'(cfg.bank[lane_tag_q[STAGE_SUBTRACTED].bank].et_edge[k] <= subtracted_q);
    end
  end

  always_ff @(posedge clk) begin
    calib_q <= calib_row[et_bin];
    subtracted8_q <= subtracted_q;
  end

  logic [PRODUCT_W-1:0] product_q;

  always_ff @(posedge clk) begin
    product_q <= PRODUCT_W'(subtracted8_q) * PRODUCT_W'(calib_q);
  end

  logic [ROUNDED_W-1:0] rounded;
  logic [PT_W-1:0] pt_q;

  assign rounded = ROUNDED_W'((product_q + PRODUCT_W'(1 << (CALIB_SHIFT - 1))) >> CALIB_SHIFT);

  always_ff @(posedge clk) begin
    if (lane_sat_q[STAGE_PRODUCT] || |rounded[ROUNDED_W-1:PT_W]) begin
      pt_q <= PT_SATURATED;
    end else begin
      pt_q <= rounded[PT_W-1:0];
    end
  end

  // Jet word
  logic [RING_W-1:0] ring;
  logic [ROW_SLOT_W-1:0] offset_row;
  logic [63:0] word;

  assign ring = cfg.bank[lane_tag_q[LAST-1].bank].sector_tower + RING_W'(lane_column_q[LAST-1]);
  assign offset_row = lane_tag_q[LAST-1].slot - ROW_SLOT_W'(HALF_ETA);

  always_comb begin
    word = '0;
    word[OBJ_PT_LSB+:PT_W] = pt_q;
    word[OBJ_ETA_LSB+:ETA_W] = {offset_row, 4'(TOWER_SIZE / 2)};
    word[OBJ_PHI_LSB+:PHI_W] = {ring, 4'(TOWER_SIZE / 2)};
    word[OBJ_QUAL_LSB+Q_EDGE] = lane_tag_q[LAST-1].slot < ROW_SLOT_W'(STRIP_OUTER) ||
        lane_tag_q[LAST-1].slot > ROW_SLOT_W'(N_ETA - 1 - STRIP_OUTER);
    word[OBJ_QUAL_LSB+Q_SATURATED] = lane_sat_q[LAST-1];
  end

  always_ff @(posedge clk) begin
    jet_word <= word;
    jet_kept <= pt_q >= cfg.bank[lane_tag_q[LAST-1].bank].jet_thr;
    jet_bin  <= lane_bin_q[LAST-1];
    jet_ring <= ring;
    jet_bank <= lane_tag_q[LAST-1].bank;
  end

  assign jet_valid = lane_valid_q[LAST];
  assign event_end = lane_end_q[LAST];

endmodule
