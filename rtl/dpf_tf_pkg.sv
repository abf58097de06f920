// Widths, formats, schedule and configuration map of the track finder
package dpf_tf_pkg;
  import dpf_base_pkg::*;

  // Layers and output lanes
  localparam int unsigned N_LAYERS = 6;
  localparam int unsigned N_LANES = 2;
  localparam int unsigned LANE_TRACKS = 64;
  localparam int unsigned IDS_PER_CELL = 2;

  // Schedule, cycles after the slot start S
  localparam int unsigned FILL_LAT = 6;
  localparam int unsigned READOUT_START = 89;
  localparam int unsigned FIT_LAT = 40;
  localparam int unsigned FRONT_STAT_CYCLE = 160;
  localparam int unsigned HEADER_CYCLE = 199;
  localparam int unsigned STORE_BUFFERS = 3;
  localparam int unsigned OUT_FIFO_DEPTH = 128;
  localparam int unsigned STORE_BUFFER_W = $clog2(STORE_BUFFERS);

  // Candidate column and row, sized for the largest array of 32 columns by 64 rows
  localparam int unsigned CAND_COLUMN_W = 5;
  localparam int unsigned CAND_ROW_W = 6;

  // Signed column offset from the array centre, wide enough for twice the offset
  localparam int unsigned COLUMN_OFFSET_W = CAND_COLUMN_W + 2;

  // Cell centre of a fit, x as the column offset times x_step and phi in row steps
  localparam int unsigned X_CENTRE_W = COLUMN_OFFSET_W + 17;
  localparam int unsigned PHI_CENTRE_W = 16;

  // Range that min_layers is clamped to
  localparam int unsigned MIN_LAYERS_LOW = 4;
  localparam int unsigned MIN_LAYERS_HIGH = 6;

  // Stub word on input link l
  localparam int unsigned STUB_PHI_LSB = 0;
  localparam int unsigned STUB_PHI_W = 14;
  localparam int unsigned STUB_R_LSB = 14;
  localparam int unsigned STUB_R_W = 12;
  localparam int unsigned STUB_Z_LSB = 26;
  localparam int unsigned STUB_Z_W = 12;
  localparam int unsigned STUB_BEND_LSB = 38;
  localparam int unsigned STUB_BEND_W = 4;
  localparam int unsigned PHI_HALF = 8192;

  localparam logic [HDR_TYPE_W-1:0] TYPE_STUB_BASE = 4'h8;
  localparam logic [HDR_TYPE_W-1:0] TYPE_TRACK_OUT = 4'h1;

  // Stub as kept in the stub store
  typedef struct packed {
    logic [STUB_R_W-1:0] r;
    logic signed [STUB_PHI_W-1:0] phi;
    logic signed [STUB_Z_W-1:0] z;
  } dpf_tf_stub_t;

  localparam int unsigned STUB_ID_W = 6;
  localparam int unsigned HIT_W = 2;

  // One layer of one Hough cell
  typedef struct packed {
    logic [HIT_W-1:0] hits;
    logic [IDS_PER_CELL-1:0][STUB_ID_W-1:0] ids;
  } dpf_tf_cell_t;

  // Fixed-point widths of the fit
  localparam int unsigned FIT_W = 16;
  localparam int unsigned X_FIT_W = 22;
  localparam int unsigned PHI_FIT_W = 20;
  localparam int unsigned CHI2_W = 24;
  localparam int unsigned CHI2_TERM_MAX = (1 << 20) - 1;
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned N_PATTERNS = 22;
  localparam int unsigned N_WEIGHTS = 4 * N_LAYERS;
  localparam int unsigned A_SHIFT = 14;
  localparam int unsigned B_SHIFT = 14;
  localparam int unsigned C_SHIFT = 10;
  localparam int unsigned D_SHIFT = 8;
  localparam int unsigned G_SHIFT = 10;
  localparam int unsigned U_SHIFT = 12;
  localparam int unsigned RZ_SHIFT = 9;

  // Output track word, fields beyond the common object word
  localparam int unsigned TRK_CHARGE_LSB = 50;
  localparam int unsigned TRK_PATTERN_LSB = 51;

  // Per-event count widths
  localparam int unsigned CAND_W = 11;
  localparam int unsigned TRACKS_W = 7;
  localparam int unsigned OVERFLOW_W = 15;
  localparam int unsigned TF_LINK_FLAGS_W = 3 * N_LAYERS;

  // Event status, presented at the header cycle
  typedef struct packed {
    logic [EVENT_ID_W-1:0] event_id;
    logic [BX_W-1:0] bx;
    logic [EPOCH_W-1:0] epoch;
    logic id_learned;
    logic [TF_LINK_FLAGS_W-1:0] link_flags;
    logic timing_err;
    logic [COUNT_W-1:0] dropped;
    logic [OVERFLOW_W-1:0] overflow;
    logic [N_LANES-1:0][CAND_W-1:0] candidates;
    logic [N_LANES-1:0][CAND_W-1:0] truncated;
    logic [N_LANES-1:0][TRACKS_W-1:0] rejected;
    logic [N_LANES-1:0][TRACKS_W-1:0] duplicates;
    logic [N_LANES-1:0][TRACKS_W-1:0] tracks;
  } dpf_tf_status_t;

  // Bend window entry
  typedef struct packed {
    logic [CAND_COLUMN_W-1:0] first;
    logic [CAND_COLUMN_W-1:0] last;
  } dpf_tf_window_t;

  localparam int unsigned BEND_ENTRIES = 16;

  // One live configuration bank, decoded
  typedef struct packed {
    logic [15:0] kr;
    logic [STUB_R_W-1:0] r_t;
    logic [15:0] x_step;
    logic [2:0] min_layers;
    logic dup_enable;
    logic [CHI2_W-1:0] chi2_cut;
    logic [15:0] z0_max;
    logic [PHI_W-1:0] sector_phi;
    logic [N_LAYERS-1:0][SHIFT_W-1:0] e_shift;
    logic [N_LAYERS-1:0][SHIFT_W-1:0] f_shift;
    dpf_tf_window_t [N_LAYERS-1:0][BEND_ENTRIES-1:0] window;
    logic [N_PATTERNS-1:0][N_WEIGHTS-1:0][FIT_W-1:0] weight;
  } dpf_tf_cfg_t;

  // Configuration word map
  localparam int unsigned TF_CFG_WORDS = 512;
  localparam int unsigned TF_CFG_ADDR_W = 9;
  localparam int unsigned TW_KR = 0;
  localparam int unsigned TW_R_T = 1;
  localparam int unsigned TW_X_STEP = 2;
  localparam int unsigned TW_CONTROL = 3;
  localparam int unsigned TW_CHI2_CUT = 4;
  localparam int unsigned TW_Z0_MAX = 5;
  localparam int unsigned TW_SECTOR_PHI = 6;
  localparam int unsigned TW_E_SHIFT = 7;
  localparam int unsigned TW_F_SHIFT = 8;
  localparam int unsigned TW_WINDOW_BASE = 16;
  localparam int unsigned TW_WEIGHT_BASE = 64;
  localparam int unsigned TW_WEIGHT_END = TW_WEIGHT_BASE + N_PATTERNS * N_WEIGHTS / 2;

  // APB register map (byte addresses of the block-specific registers)
  localparam int unsigned TF_APB_ADDR_W = 13;
  localparam logic [31:0] TF_BLOCK_ID = 32'h4450_5401;
  localparam int unsigned TF_N_COUNTERS = 17;
  localparam int unsigned TF_INC_W = 16;
  localparam int unsigned TC_EVENTS = 0;
  localparam int unsigned TC_DROPPED = 1;
  localparam int unsigned TC_OVERFLOW = 2;
  localparam int unsigned TC_CANDIDATES = 3;
  localparam int unsigned TC_TRUNCATED = 4;
  localparam int unsigned TC_REJECTED = 5;
  localparam int unsigned TC_DUPLICATES = 6;
  localparam int unsigned TC_TRACKS = 7;
  localparam int unsigned TC_TIMING = 8;
  localparam int unsigned TC_APPLIED = 9;
  localparam int unsigned TC_COMMITS_REJECTED = 10;
  localparam int unsigned TC_LINK_BASE = 11;

  // Hit pattern to weight-table index: the 22 masks of four or more layers in ascending order, 31 for others
  function automatic logic [4:0] dpf_tf_pattern_index(input logic [N_LAYERS-1:0] mask);
    logic [4:0] index;
    int unsigned n;
    index = 5'd31;
    n = 0;
    for (int unsigned candidate = 0; candidate < 64; candidate++) begin
      if ($countones(6'(candidate)) >= 4) begin
        if (mask == 6'(candidate)) index = 5'(n);
        n++;
      end
    end
    return index;
  endfunction

  // Word masks: bits that exist in each configuration word
  function automatic logic [31:0] dpf_tf_word_mask(input int unsigned index);
    if (index == TW_KR || index == TW_X_STEP || index == TW_Z0_MAX) return 32'h0000_FFFF;
    if (index == TW_R_T) return 32'h0000_0FFF;
    if (index == TW_CONTROL) return 32'h0000_0107;
    if (index == TW_CHI2_CUT) return 32'h00FF_FFFF;
    if (index == TW_SECTOR_PHI) return 32'h0000_03FF;
    if (index == TW_E_SHIFT || index == TW_F_SHIFT) return 32'h3FFF_FFFF;
    if (index >= TW_WINDOW_BASE && index < TW_WINDOW_BASE + N_LAYERS * BEND_ENTRIES / 2) return 32'h1F1F_1F1F;
    if (index >= TW_WEIGHT_BASE && index < TW_WEIGHT_END) return 32'hFFFF_FFFF;
    return 32'h0;
  endfunction

  // Reset value of both live banks and the shadow bank
  function automatic logic [TF_CFG_WORDS-1:0][31:0] dpf_tf_cfg_defaults(input int unsigned n_qpt);
    logic [TF_CFG_WORDS-1:0][31:0] words;
    for (int unsigned i = 0; i < TF_CFG_WORDS; i++) begin
      words[i] = '0;
    end
    words[TW_KR] = 32'd6088;
    words[TW_R_T] = 32'd1160;
    words[TW_X_STEP] = 32'((131072 + 3 * n_qpt / 2) / (3 * n_qpt));
    words[TW_CONTROL] = 32'h0000_0105;
    words[TW_CHI2_CUT] = 32'd128;
    words[TW_Z0_MAX] = 32'd3200;
    words[TW_SECTOR_PHI] = 32'd0;
    for (int unsigned l = 0; l < N_LAYERS; l++) begin
      words[TW_E_SHIFT][SHIFT_W*l+:SHIFT_W] = SHIFT_W'(11);
      words[TW_F_SHIFT][SHIFT_W*l+:SHIFT_W] = (l < 3) ? SHIFT_W'(8) : SHIFT_W'(16);
      for (int unsigned j = 0; j < BEND_ENTRIES / 2; j++) begin
        words[TW_WINDOW_BASE+8*l+j] = {3'd0, 5'(n_qpt - 1), 8'd0, 3'd0, 5'(n_qpt - 1), 8'd0};
      end
    end
    for (int unsigned p = 0; p < N_PATTERNS; p++) begin
      for (int unsigned w = 0; w < N_WEIGHTS; w++) begin
        words[TW_WEIGHT_BASE+(N_WEIGHTS/2)*p+w/2][16*(w%2)+:16] = dpf_tf_tables_pkg::WEIGHT_DEFAULT[p][w];
      end
    end
    return words;
  endfunction

  function automatic logic [TF_CFG_WORDS-1:0][31:0] dpf_tf_cfg_masks();
    logic [TF_CFG_WORDS-1:0][31:0] masks;
    for (int unsigned i = 0; i < TF_CFG_WORDS; i++) begin
      masks[i] = dpf_tf_word_mask(i);
    end
    return masks;
  endfunction

  // Bank decode from configuration words
  function automatic dpf_tf_cfg_t dpf_tf_cfg_decode(input logic [TF_CFG_WORDS-1:0][31:0] words);
    dpf_tf_cfg_t cfg;
    cfg.kr = words[TW_KR][15:0];
    cfg.r_t = words[TW_R_T][STUB_R_W-1:0];
    cfg.x_step = words[TW_X_STEP][15:0];
    cfg.min_layers = words[TW_CONTROL][2:0];
    cfg.dup_enable = words[TW_CONTROL][8];
    cfg.chi2_cut = words[TW_CHI2_CUT][CHI2_W-1:0];
    cfg.z0_max = words[TW_Z0_MAX][15:0];
    cfg.sector_phi = words[TW_SECTOR_PHI][PHI_W-1:0];
    for (int unsigned l = 0; l < N_LAYERS; l++) begin
      cfg.e_shift[l] = words[TW_E_SHIFT][SHIFT_W*l+:SHIFT_W];
      cfg.f_shift[l] = words[TW_F_SHIFT][SHIFT_W*l+:SHIFT_W];
      for (int unsigned b = 0; b < BEND_ENTRIES; b++) begin
        cfg.window[l][b].first = words[TW_WINDOW_BASE+8*l+b/2][16*(b%2)+:CAND_COLUMN_W];
        cfg.window[l][b].last  = words[TW_WINDOW_BASE+8*l+b/2][16*(b%2)+8+:CAND_COLUMN_W];
      end
    end
    for (int unsigned p = 0; p < N_PATTERNS; p++) begin
      for (int unsigned w = 0; w < N_WEIGHTS; w++) begin
        cfg.weight[p][w] = words[TW_WEIGHT_BASE+(N_WEIGHTS/2)*p+w/2][16*(w%2)+:16];
      end
    end
    return cfg;
  endfunction

endpackage
