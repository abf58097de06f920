// Widths, formats, schedule and configuration map of the calorimeter trigger
package dpf_calo_pkg;
  import dpf_base_pkg::*;

  // Links and grid
  localparam int unsigned CALO_LINKS = 4;
  localparam int unsigned CALO_OUTS = 3;
  localparam int unsigned OUT_HAD = 0;
  localparam int unsigned OUT_EM = 1;
  localparam int unsigned OUT_JET = 2;
  localparam int unsigned TOWERS_PER_WORD = 3;
  localparam int unsigned HALO = 7;
  localparam int unsigned MAX_CORE = 8;
  localparam int unsigned MAX_COLUMNS = MAX_CORE + 2 * HALO;
  localparam int unsigned MAX_ETA = 32;
  localparam int unsigned RING_W = 6;
  localparam int unsigned TOWER_SIZE = 16;

  // Row stream: 33 row slots per event, one every two cycles
  localparam int unsigned ROW_SLOTS = SLOT_CYCLES / 2;
  localparam int unsigned ROW_SLOT_W = 6;
  localparam int unsigned ROW_FIRST_CYCLE = ALIGN_START + 1;
  localparam int unsigned WINDOW_ROWS = 15;

  // Finder radii and the slot lag of each decision behind its centre row
  localparam int unsigned CLUSTER_RADIUS = 2;
  localparam int unsigned COVER_HALO = 3;
  localparam int unsigned JET_RADIUS = 4;
  localparam int unsigned STRIP_OUTER = 7;
  localparam int unsigned EM_LAG = 2;
  localparam int unsigned HAD_LAG = 5;
  localparam int unsigned JET_LAG = 7;

  // Schedule, cycles after the slot start S
  localparam int unsigned RESULTS_CYCLE = 140;
  localparam int unsigned OUT_DELAY_MIN = RESULTS_CYCLE + 2;
  localparam int unsigned OUT_DELAY_MAX = 240;
  localparam int unsigned OUT_DELAY_DEFAULT = 199;
  localparam int unsigned OUT_FIFO_DEPTH = 128;

  // Tower values, 0.5 GeV per count
  localparam int unsigned ET_W = 10;
  localparam int unsigned TOTAL_W = ET_W + 1;
  localparam logic [ET_W-1:0] ET_SATURATED = '1;

  // Sums of 3 x 3, 5 x 5 and 9 x 9 towers, and of the core columns
  localparam int unsigned SUM3_W = TOTAL_W + 4;
  localparam int unsigned SUM5_W = TOTAL_W + 5;
  localparam int unsigned SUM9_W = TOTAL_W + 7;
  localparam int unsigned COLUMN_SUM_W = TOTAL_W + 5;

  // Configuration field widths
  localparam int unsigned FRACTION_W = 8;
  localparam int unsigned CALIB_W = 10;
  localparam int unsigned CALIB_SHIFT = 7;
  localparam int unsigned ETA_BINS = MAX_ETA / 2;
  localparam int unsigned ETA_BIN_W = 4;
  localparam int unsigned ET_BINS = 8;
  localparam int unsigned ET_EDGES = ET_BINS - 1;
  localparam int unsigned ET_BIN_W = 3;
  localparam int unsigned EDGE_W = SUM9_W;

  // Object quality bits
  localparam int unsigned Q_HOE = 0;
  localparam int unsigned Q_ISOLATED = 1;
  localparam int unsigned Q_EDGE = 0;
  localparam int unsigned Q_SATURATED = 2;
  localparam int signed POSITION_SHIFT = 4;

  // Sums words
  localparam int unsigned SCALAR_W = 19;
  localparam int unsigned VECTOR_W = 20;
  localparam int unsigned SUMS_X_LSB = SCALAR_W;
  localparam int unsigned SUMS_Y_LSB = SCALAR_W + VECTOR_W;
  localparam int unsigned SUMS_FLAG = SCALAR_W + 2 * VECTOR_W;
  localparam int unsigned TRIG_W = 12;
  localparam int unsigned TRIG_SHIFT = 11;

  // Per-event count widths
  localparam int unsigned CLUSTER_COUNT_W = 6;
  localparam int unsigned JET_COUNT_W = 5;
  localparam int unsigned TOWER_COUNT_W = 10;
  localparam int unsigned CALO_LINK_FLAGS_W = 3 * CALO_LINKS;

  // One tower after mask and thresholds
  typedef struct packed {
    logic sat_h;
    logic sat_e;
    logic [ET_W-1:0] hcal;
    logic [ET_W-1:0] ecal;
  } dpf_calo_tower_t;

  // One row slot of the stream; live marks a grid row, and the towers of other slots are 0
  typedef struct packed {
    logic live;
    logic parity;
    logic bank;
    logic [ROW_SLOT_W-1:0] slot;
    dpf_calo_tower_t [MAX_COLUMNS-1:0] towers;
  } dpf_calo_row_t;

  // Event status, presented at the header cycle
  typedef struct packed {
    logic [EVENT_ID_W-1:0] event_id;
    logic [BX_W-1:0] bx;
    logic [EPOCH_W-1:0] epoch;
    logic id_learned;
    logic [CALO_LINK_FLAGS_W-1:0] link_flags;
    logic timing_err;
    logic [COUNT_W-1:0] dropped;
    logic [TOWER_COUNT_W-1:0] masked;
    logic [TOWER_COUNT_W-1:0] saturated;
    logic [CLUSTER_COUNT_W-1:0] em_sent;
    logic [CLUSTER_COUNT_W-1:0] em_failed;
    logic [CLUSTER_COUNT_W-1:0] had_sent;
    logic [JET_COUNT_W-1:0] jets_found;
    logic [JET_COUNT_W-1:0] jets_below;
    logic [JET_COUNT_W-1:0] jets_sent;
    logic [JET_COUNT_W-1:0] jets_truncated;
  } dpf_calo_status_t;

  // One live configuration bank, decoded
  typedef struct packed {
    logic [ET_W-1:0] ecal_thr;
    logic [ET_W-1:0] hcal_thr;
    logic [ET_W-1:0] em_seed_thr;
    logic [TOTAL_W-1:0] had_seed_thr;
    logic [TOTAL_W-1:0] jet_seed_thr;
    logic [FRACTION_W-1:0] hoe_max;
    logic [FRACTION_W-1:0] iso_max;
    logic [PT_W-1:0] jet_thr;
    logic [PT_W-1:0] ht_min;
    logic [4:0] ht_eta_max;
    logic [RING_W-1:0] sector_tower;
    logic [ET_EDGES-1:0][EDGE_W-1:0] et_edge;
    logic [MAX_ETA-1:0][MAX_COLUMNS-1:0] mask;
    logic [ETA_BINS-1:0][ET_BINS-1:0][CALIB_W-1:0] calib;
  } dpf_calo_cfg_t;

  // Configuration word map
  localparam int unsigned CALO_CFG_WORDS = 128;
  localparam int unsigned CALO_CFG_ADDR_W = 7;
  localparam int unsigned CW_TOWER_THR = 0;
  localparam int unsigned CW_SEED_THR = 1;
  localparam int unsigned CW_JET_SEED = 2;
  localparam int unsigned CW_SHAPE = 3;
  localparam int unsigned CW_JET_THR = 4;
  localparam int unsigned CW_HT = 5;
  localparam int unsigned CW_SECTOR = 6;
  localparam int unsigned CW_EDGE_BASE = 8;
  localparam int unsigned CW_MASK_BASE = 16;
  localparam int unsigned CW_CALIB_BASE = 64;

  // APB register map
  localparam int unsigned CALO_APB_ADDR_W = 11;
  localparam logic [31:0] CALO_BLOCK_ID = 32'h4450_4301;
  localparam int unsigned CALO_N_COUNTERS = 18;
  localparam int unsigned CALO_INC_W = 16;
  localparam int unsigned CC_EVENTS = 0;
  localparam int unsigned CC_DROPPED = 1;
  localparam int unsigned CC_MASKED = 2;
  localparam int unsigned CC_SATURATED = 3;
  localparam int unsigned CC_EM_SENT = 4;
  localparam int unsigned CC_EM_FAILED = 5;
  localparam int unsigned CC_HAD_SENT = 6;
  localparam int unsigned CC_JETS_FOUND = 7;
  localparam int unsigned CC_JETS_BELOW = 8;
  localparam int unsigned CC_JETS_SENT = 9;
  localparam int unsigned CC_JETS_TRUNCATED = 10;
  localparam int unsigned CC_TIMING = 11;
  localparam int unsigned CC_APPLIED = 12;
  localparam int unsigned CC_COMMITS_REJECTED = 13;
  localparam int unsigned CC_LINK_BASE = 14;

  // |eta| bin of grid row c, one per pair of rows at the same distance from the centre
  function automatic logic [ETA_BIN_W-1:0] dpf_calo_eta_bin(input int unsigned n_eta, input int unsigned row);
    return (row >= n_eta / 2) ? ETA_BIN_W'(row - n_eta / 2) : ETA_BIN_W'(n_eta / 2 - 1 - row);
  endfunction

  // Word masks: bits that exist in each configuration word
  function automatic logic [31:0] dpf_calo_word_mask(input int unsigned index);
    if (index == CW_TOWER_THR) return 32'h03FF_03FF;
    if (index == CW_SEED_THR) return 32'h07FF_03FF;
    if (index == CW_JET_SEED) return 32'h0000_07FF;
    if (index == CW_SHAPE) return 32'h00FF_00FF;
    if (index == CW_JET_THR) return 32'h0000_FFFF;
    if (index == CW_HT) return 32'h001F_FFFF;
    if (index == CW_SECTOR) return 32'h0000_003F;
    if (index >= CW_EDGE_BASE && index < CW_EDGE_BASE + ET_EDGES) return 32'h0003_FFFF;
    if (index >= CW_MASK_BASE && index < CW_MASK_BASE + MAX_ETA) return 32'h003F_FFFF;
    if (index >= CW_CALIB_BASE && index < CALO_CFG_WORDS) return 32'h03FF_03FF;
    return 32'h0;
  endfunction

  // Reset value of both live banks and the shadow bank
  function automatic logic [CALO_CFG_WORDS-1:0][31:0] dpf_calo_cfg_defaults();
    logic [CALO_CFG_WORDS-1:0][31:0] words;
    int unsigned edges[ET_EDGES] = '{20, 40, 60, 80, 120, 160, 240};
    for (int unsigned i = 0; i < CALO_CFG_WORDS; i++) begin
      words[i] = '0;
    end
    words[CW_TOWER_THR] = {16'd1, 16'd1};
    words[CW_SEED_THR] = {16'd6, 16'd4};
    words[CW_JET_SEED] = 32'd10;
    words[CW_SHAPE] = {16'd32, 16'd16};
    words[CW_JET_THR] = 32'd60;
    words[CW_HT] = {16'd15, 16'd120};
    for (int unsigned k = 0; k < ET_EDGES; k++) begin
      words[CW_EDGE_BASE+k] = 32'(edges[k]);
    end
    for (int unsigned i = CW_CALIB_BASE; i < CALO_CFG_WORDS; i++) begin
      words[i] = {16'd256, 16'd256};
    end
    return words;
  endfunction

  function automatic logic [CALO_CFG_WORDS-1:0][31:0] dpf_calo_cfg_masks();
    logic [CALO_CFG_WORDS-1:0][31:0] masks;
    for (int unsigned i = 0; i < CALO_CFG_WORDS; i++) begin
      masks[i] = dpf_calo_word_mask(i);
    end
    return masks;
  endfunction

  // Bank decode from configuration words
  function automatic dpf_calo_cfg_t dpf_calo_cfg_decode(input logic [CALO_CFG_WORDS-1:0][31:0] words);
    dpf_calo_cfg_t cfg;
    cfg.ecal_thr = words[CW_TOWER_THR][ET_W-1:0];
    cfg.hcal_thr = words[CW_TOWER_THR][16+:ET_W];
    cfg.em_seed_thr = words[CW_SEED_THR][ET_W-1:0];
    cfg.had_seed_thr = words[CW_SEED_THR][16+:TOTAL_W];
    cfg.jet_seed_thr = words[CW_JET_SEED][TOTAL_W-1:0];
    cfg.hoe_max = words[CW_SHAPE][FRACTION_W-1:0];
    cfg.iso_max = words[CW_SHAPE][16+:FRACTION_W];
    cfg.jet_thr = words[CW_JET_THR][PT_W-1:0];
    cfg.ht_min = words[CW_HT][PT_W-1:0];
    cfg.ht_eta_max = words[CW_HT][20:16];
    cfg.sector_tower = words[CW_SECTOR][RING_W-1:0];
    for (int unsigned k = 0; k < ET_EDGES; k++) begin
      cfg.et_edge[k] = words[CW_EDGE_BASE+k][EDGE_W-1:0];
    end
    for (int unsigned e = 0; e < MAX_ETA; e++) begin
      cfg.mask[e] = words[CW_MASK_BASE+e][MAX_COLUMNS-1:0];
    end
    for (int unsigned b = 0; b < ETA_BINS; b++) begin
      for (int unsigned k = 0; k < ET_BINS; k++) begin
        cfg.calib[b][k] = words[CW_CALIB_BASE+4*b+k/2][16*(k%2)+:CALIB_W];
      end
    end
    return cfg;
  endfunction

endpackage
