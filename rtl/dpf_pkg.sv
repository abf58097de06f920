// Widths, formats, register map and schedule of Dahlia-PF
package dpf_pkg;

  import dpf_base_pkg::*;

  // Shared names, seen by every file that imports dpf_pkg
  // slang exports a wildcard-imported name only where this package uses it, so each one is exported by name.
  export dpf_base_pkg::BX_CYCLES;
  export dpf_base_pkg::SLOT_BX;
  export dpf_base_pkg::SLOT_CYCLES;
  export dpf_base_pkg::LINK_WINDOW;
  export dpf_base_pkg::MAX_LINK_OBJ;
  export dpf_base_pkg::DEADLINE;
  export dpf_base_pkg::ALIGN_START;
  export dpf_base_pkg::COUNT_W;
  export dpf_base_pkg::PT_W;
  export dpf_base_pkg::ETA_W;
  export dpf_base_pkg::PHI_W;
  export dpf_base_pkg::Z0_W;
  export dpf_base_pkg::QUAL_W;
  export dpf_base_pkg::OBJ_PT_LSB;
  export dpf_base_pkg::OBJ_ETA_LSB;
  export dpf_base_pkg::OBJ_PHI_LSB;
  export dpf_base_pkg::OBJ_Z0_LSB;
  export dpf_base_pkg::OBJ_QUAL_LSB;
  export dpf_base_pkg::HDR_COUNT_LSB;
  export dpf_base_pkg::HDR_COUNT_W;
  export dpf_base_pkg::HDR_BX_LSB;
  export dpf_base_pkg::BX_W;
  export dpf_base_pkg::HDR_ID_LSB;
  export dpf_base_pkg::EVENT_ID_W;
  export dpf_base_pkg::HDR_TYPE_LSB;
  export dpf_base_pkg::HDR_TYPE_W;
  export dpf_base_pkg::TYPE_TRACK;
  export dpf_base_pkg::TYPE_HAD;
  export dpf_base_pkg::TYPE_EM;
  export dpf_base_pkg::TYPE_MU;
  export dpf_base_pkg::EPOCH_W;
  export dpf_base_pkg::FLAG_SHORT;
  export dpf_base_pkg::FLAG_LONG;
  export dpf_base_pkg::FLAG_MISALIGNED;
  export dpf_base_pkg::dpf_commit_phase_e;
  export dpf_base_pkg::COMMIT_IDLE;
  export dpf_base_pkg::COMMIT_DRAIN;
  export dpf_base_pkg::COMMIT_COPY;
  export dpf_base_pkg::COMMIT_ORBIT;
  export dpf_base_pkg::REG_ID;
  export dpf_base_pkg::REG_BUILD0;
  export dpf_base_pkg::REG_BUILD1;
  export dpf_base_pkg::REG_CTRL;
  export dpf_base_pkg::REG_STATUS;
  export dpf_base_pkg::REG_EXPECTED_CRC;
  export dpf_base_pkg::REG_LAST_CRC;
  export dpf_base_pkg::REG_IRQ_STATUS;
  export dpf_base_pkg::REG_IRQ_MASK;
  export dpf_base_pkg::REG_CNT_EVENTS;
  export dpf_base_pkg::CTRL_COMMIT;
  export dpf_base_pkg::CTRL_CLEAR;
  export dpf_base_pkg::ST_LOCKED;
  export dpf_base_pkg::ST_ID_LEARNED;
  export dpf_base_pkg::ST_PENDING;
  export dpf_base_pkg::ST_PHASE_LSB;
  export dpf_base_pkg::ST_ACTIVE_BANK;
  export dpf_base_pkg::ST_REJECTED;
  export dpf_base_pkg::ST_CORE_RESET;
  export dpf_base_pkg::ST_EPOCH_LSB;
  export dpf_base_pkg::IRQ_APPLIED;
  export dpf_base_pkg::IRQ_REJECTED;
  export dpf_base_pkg::IRQ_LINK;
  export dpf_base_pkg::IRQ_TIMING;
  export dpf_base_pkg::IRQ_W;

  // Schedule
  localparam int unsigned REGION_SLOT = 11;

  // Unit latencies, fixed by the schedule (cycles)
  localparam int unsigned REGION_READY = 5;
  localparam int unsigned LINK_LAT = 48;
  localparam int unsigned PUPPI_LAT = 48;
  localparam int unsigned SORT_LAT = 24;
  localparam int unsigned FRAME_WORDS = 66;
  localparam int unsigned VERTEX_READY = 24;

  // Size limits
  localparam int unsigned MAX_REGIONS = 9;
  localparam int unsigned REGION_W = 4;
  localparam int unsigned N_LINKS = 5;
  localparam int unsigned N_REGION_CANDS = 32;
  localparam int unsigned N_OUT = 64;
  localparam int unsigned TRAILER_REGION_W = 7;

  // Distances
  localparam int unsigned DR2_W = 15;
  localparam int unsigned CONE_W = 14;
  localparam int unsigned DELTA_CAP = 127;

  // Links
  localparam int unsigned LINK_TRK1 = 1;
  localparam int unsigned LINK_HAD = 2;
  localparam int unsigned LINK_EM = 3;
  localparam int unsigned LINK_MU = 4;

  localparam logic [N_LINKS-1:0][HDR_TYPE_W-1:0] LINK_TYPES = {TYPE_MU, TYPE_EM, TYPE_HAD, TYPE_TRACK, TYPE_TRACK};
  localparam int unsigned ID_VOTE = 3;
  localparam int unsigned LINK_FLAGS_W = 3 * N_LINKS;

  // Decoded object
  typedef struct packed {
    logic [QUAL_W-1:0] qual;
    logic signed [Z0_W-1:0] z0;
    logic [PHI_W-1:0] phi;
    logic signed [ETA_W-1:0] eta;
    logic [PT_W-1:0] pt;
  } dpf_obj_t;

  // Object held in a region bank
  typedef struct packed {
    logic valid;
    logic home;
    dpf_obj_t obj;
  } dpf_robj_t;

  // Candidate types
  typedef enum logic [2:0] {
    CT_NONE = 3'd0,
    CT_CHARGED = 3'd1,
    CT_ELECTRON = 3'd2,
    CT_MUON = 3'd3,
    CT_PHOTON = 3'd4,
    CT_NEUTRAL = 3'd5
  } dpf_ctype_e;

  // Candidate inside the lanes
  typedef struct packed {
    logic valid;
    dpf_ctype_e ctype;
    logic halo;
    logic removed;
    logic [1:0] nobj;
    logic [PT_W-1:0] pt;
    logic signed [ETA_W-1:0] eta;
    logic [PHI_W-1:0] phi;
    logic signed [Z0_W-1:0] z0;
  } dpf_cand_t;

  // Output candidate word
  localparam int unsigned CW_PT_LSB = 0;
  localparam int unsigned CW_ETA_LSB = 16;
  localparam int unsigned CW_PHI_LSB = 26;
  localparam int unsigned CW_Z0_LSB = 36;
  localparam int unsigned CW_TYPE_LSB = 46;
  localparam int unsigned CW_REGION_LSB = 49;
  localparam int unsigned CW_NOBJ_LSB = 53;

  // First trailer word
  localparam int unsigned TR_ID_LSB = 0;
  localparam int unsigned TR_BX_LSB = 16;
  localparam int unsigned TR_EPOCH_LSB = 28;
  localparam int unsigned TR_FLAGS_LSB = 36;
  localparam int unsigned TR_TIMING_LSB = 51;
  localparam int unsigned TR_LOST_LSB = 52;
  localparam int unsigned TR_LEARNED_LSB = 62;

  // Event tag, carried with every event strobe
  typedef struct packed {
    logic [EVENT_ID_W-1:0] event_id;
    logic [BX_W-1:0] bx;
    logic bank;
    logic [EPOCH_W-1:0] epoch;
    logic [LINK_FLAGS_W-1:0] link_flags;
    logic timing_err;
    logic id_learned;
    logic [COUNT_W-1:0] drops;
    logic [COUNT_W-1:0] outside;
  } dpf_tag_t;

  // Per-event counts by cause, reported with the last output word
  typedef struct packed {
    logic [COUNT_W-1:0] drops;
    logic [COUNT_W-1:0] outside;
    logic [COUNT_W-1:0] regz_trunc;
    logic [COUNT_W-1:0] region_trunc;
    logic [COUNT_W-1:0] sector_trunc;
    logic [COUNT_W-1:0] pileup;
    logic [COUNT_W-1:0] boundary;
  } dpf_causes_t;

  // Region bounds and pile-up parameters of one region
  typedef struct packed {
    logic signed [ETA_W-1:0] eta_lo;
    logic signed [ETA_W-1:0] eta_hi;
    logic [PHI_W-1:0] phi_lo;
    logic [PHI_W-1:0] phi_hi;
    logic signed [15:0] median;
    logic [15:0] inv_rms;
  } dpf_region_cfg_t;

  localparam int unsigned RES_ENTRIES = 64;
  localparam int unsigned WEIGHT_ENTRIES = 256;
  localparam int unsigned WEIGHT_W = 9;

  // One live configuration bank, decoded
  typedef struct packed {
    logic [7:0] halo_eta;
    logic [7:0] halo_phi;
    logic [CONE_W-1:0] cone_mu;
    logic [CONE_W-1:0] cone_em;
    logic [CONE_W-1:0] cone_had;
    logic [PT_W-1:0] vtx_pt_min;
    logic [PT_W-1:0] vtx_pt_max;
    logic [QUAL_W-1:0] vtx_qual_min;
    logic [3:0] vtx_window;
    logic [Z0_W-1:0] dz_cut;
    logic [CONE_W-1:0] cone_pu;
    logic [CONE_W-1:0] dr2_min;
    logic signed [15:0] alpha_floor;
    logic [PT_W-1:0] min_wpt;
    dpf_region_cfg_t [MAX_REGIONS-1:0] region;
    logic [RES_ENTRIES-1:0][15:0] res_had;
    logic [RES_ENTRIES-1:0][15:0] res_em;
    logic [WEIGHT_ENTRIES-1:0][WEIGHT_W-1:0] weight;
  } dpf_cfg_t;

  // Configuration word map (word index in the shadow and live windows)
  localparam int unsigned CFG_WORDS = 256;
  localparam int unsigned CFG_ADDR_W = 8;
  localparam int unsigned CW_HALO = 0;
  localparam int unsigned CW_CONE_MU = 1;
  localparam int unsigned CW_CONE_EM = 2;
  localparam int unsigned CW_CONE_HAD = 3;
  localparam int unsigned CW_VTX_PT = 4;
  localparam int unsigned CW_VTX_SEL = 5;
  localparam int unsigned CW_DZ_CUT = 6;
  localparam int unsigned CW_PU_CONE = 7;
  localparam int unsigned CW_ALPHA_FLOOR = 8;
  localparam int unsigned CW_MIN_WPT = 9;
  localparam int unsigned CW_REGION_BASE = 16;
  localparam int unsigned CW_RES_HAD_BASE = 64;
  localparam int unsigned CW_RES_EM_BASE = 96;
  localparam int unsigned CW_WEIGHT_BASE = 128;

  // Dahlia-PF registers (byte addresses), beside the common ones
  localparam int unsigned APB_ADDR_W = 12;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_DROPS = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_OUTSIDE = 12'h048;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_REGZ_TRUNC = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_REGION_TRUNC = 12'h050;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_SECTOR_TRUNC = 12'h054;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_PILEUP = 12'h058;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_TIMING = 12'h05C;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_APPLIED = 12'h060;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_REJECTED = 12'h064;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_LINK_BASE = 12'h068;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_BOUNDARY = 12'h07C;
  // The register file places the windows from its address width, so only software and the testbenches read these.
  /* verilator lint_off UNUSEDPARAM */
  localparam logic [APB_ADDR_W-1:0] SHADOW_BASE = 12'h400;
  localparam logic [APB_ADDR_W-1:0] LIVE_BASE = 12'h800;
  /* verilator lint_on UNUSEDPARAM */

  localparam logic [31:0] BLOCK_ID = 32'h4450_4601;

  // Lanes and regions per lane
  function automatic int unsigned dpf_lanes(input int unsigned n_regions);
    return (n_regions + 5) / 6;
  endfunction

  function automatic int unsigned dpf_lane_regions(input int unsigned n_regions);
    return (n_regions + dpf_lanes(n_regions) - 1) / dpf_lanes(n_regions);
  endfunction

  function automatic int unsigned dpf_clusters_per_cycle(input int unsigned n_had, input int unsigned n_em,
                                                         input int unsigned n_mu);
    return (n_had + n_em + n_mu + REGION_SLOT - 1) / REGION_SLOT;
  endfunction

  // Last output word of an event, counted from its deadline
  function automatic int unsigned dpf_out_offset(input int unsigned n_regions);
    return REGION_READY + REGION_SLOT * (dpf_lane_regions(n_regions) - 1) + LINK_LAT + PUPPI_LAT + SORT_LAT +
        FRAME_WORDS - 1;
  endfunction

  // Object word decode
  // The reserved bits of an object word are ignored by design.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic dpf_obj_t dpf_decode(input logic [63:0] word);
    dpf_obj_t obj;
    obj.pt = word[OBJ_PT_LSB+:PT_W];
    obj.eta = word[OBJ_ETA_LSB+:ETA_W];
    obj.phi = word[OBJ_PHI_LSB+:PHI_W];
    obj.z0 = word[OBJ_Z0_LSB+:Z0_W];
    obj.qual = word[OBJ_QUAL_LSB+:QUAL_W];
    return obj;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Default configuration of a build
  function automatic dpf_cfg_t dpf_cfg_default(input int unsigned n_regions);
    dpf_cfg_t cfg;
    cfg = '0;
    cfg.halo_eta = 8'd40;
    cfg.halo_phi = 8'd40;
    cfg.cone_mu = 14'd400;
    cfg.cone_em = 14'd256;
    cfg.cone_had = 14'd1600;
    cfg.vtx_pt_min = 16'd8;
    cfg.vtx_pt_max = 16'd400;
    cfg.vtx_qual_min = 4'd1;
    cfg.vtx_window = 4'd3;
    cfg.dz_cut = 10'd20;
    cfg.cone_pu = 14'd4096;
    cfg.dr2_min = 14'd16;
    cfg.alpha_floor = -16'sd8192;
    cfg.min_wpt = 16'd4;
    for (int unsigned r = 0; r < MAX_REGIONS; r++) begin
      if (r < n_regions) begin
        cfg.region[r].eta_lo = -10'sd256;
        cfg.region[r].eta_hi = 10'sd255;
        cfg.region[r].phi_lo = PHI_W'((r * 1024) / n_regions);
        cfg.region[r].phi_hi = PHI_W'(((r + 1) * 1024) / n_regions - 1);
        cfg.region[r].median = 16'sd4096;
        cfg.region[r].inv_rms = 16'd2048;
      end
    end
    for (int unsigned eta_bin = 0; eta_bin < 4; eta_bin++) begin
      for (int unsigned e_bin = 0; e_bin < 16; e_bin++) begin
        cfg.res_had[eta_bin*16+e_bin] = 16'(((32'd1 << e_bin) >> 1) + 32'd16 + 32'd4 * eta_bin);
        cfg.res_em[eta_bin*16+e_bin] = 16'(((32'd1 << e_bin) >> 2) + 32'd8 + 32'd2 * eta_bin);
      end
    end
    for (int unsigned i = 0; i < WEIGHT_ENTRIES; i++) begin
      cfg.weight[i] = dpf_tables_pkg::WEIGHT_DEFAULT[i];
    end
    return cfg;
  endfunction

  // Configuration word as read back (unused bits read as zero)
  function automatic logic [31:0] dpf_cfg_read(input dpf_cfg_t cfg, input logic [CFG_ADDR_W-1:0] index);
    logic [31:0] word;
    int unsigned idx;
    int unsigned r;
    idx = int'(index);
    word = '0;
    if (idx == CW_HALO) begin
      word = {16'd0, cfg.halo_phi, cfg.halo_eta};
    end else if (idx == CW_CONE_MU) begin
      word[CONE_W-1:0] = cfg.cone_mu;
    end else if (idx == CW_CONE_EM) begin
      word[CONE_W-1:0] = cfg.cone_em;
    end else if (idx == CW_CONE_HAD) begin
      word[CONE_W-1:0] = cfg.cone_had;
    end else if (idx == CW_VTX_PT) begin
      word = {cfg.vtx_pt_max, cfg.vtx_pt_min};
    end else if (idx == CW_VTX_SEL) begin
      word[7:0] = {cfg.vtx_window, cfg.vtx_qual_min};
    end else if (idx == CW_DZ_CUT) begin
      word[Z0_W-1:0] = cfg.dz_cut;
    end else if (idx == CW_PU_CONE) begin
      word[CONE_W-1:0] = cfg.cone_pu;
      word[16+:CONE_W] = cfg.dr2_min;
    end else if (idx == CW_ALPHA_FLOOR) begin
      word[15:0] = cfg.alpha_floor;
    end else if (idx == CW_MIN_WPT) begin
      word[15:0] = cfg.min_wpt;
    end else if (idx >= CW_REGION_BASE && idx < CW_REGION_BASE + 4 * MAX_REGIONS) begin
      r = (idx - CW_REGION_BASE) / 4;
      case ((idx - CW_REGION_BASE) % 4)
        0: begin
          word[9:0] = cfg.region[r].eta_lo;
          word[25:16] = cfg.region[r].eta_hi;
        end
        1: begin
          word[9:0] = cfg.region[r].phi_lo;
          word[25:16] = cfg.region[r].phi_hi;
        end
        2: word = {cfg.region[r].inv_rms, cfg.region[r].median};
        default: word = '0;
      endcase
    end else if (idx >= CW_RES_HAD_BASE && idx < CW_RES_EM_BASE) begin
      word = {cfg.res_had[2*(idx-CW_RES_HAD_BASE)+1], cfg.res_had[2*(idx-CW_RES_HAD_BASE)]};
    end else if (idx >= CW_RES_EM_BASE && idx < CW_WEIGHT_BASE) begin
      word = {cfg.res_em[2*(idx-CW_RES_EM_BASE)+1], cfg.res_em[2*(idx-CW_RES_EM_BASE)]};
    end else if (idx >= CW_WEIGHT_BASE) begin
      word[WEIGHT_W-1:0] = cfg.weight[2*(idx-CW_WEIGHT_BASE)];
      word[16+:WEIGHT_W] = cfg.weight[2*(idx-CW_WEIGHT_BASE)+1];
    end
    return word;
  endfunction

  // Configuration word written into a bank (unused bits are dropped)
  function automatic dpf_cfg_t dpf_cfg_write(input dpf_cfg_t cfg, input logic [CFG_ADDR_W-1:0] index,
                                             input logic [31:0] word);
    dpf_cfg_t next;
    int unsigned idx;
    int unsigned r;
    next = cfg;
    idx = int'(index);
    if (idx == CW_HALO) begin
      next.halo_eta = word[7:0];
      next.halo_phi = word[15:8];
    end else if (idx == CW_CONE_MU) begin
      next.cone_mu = word[CONE_W-1:0];
    end else if (idx == CW_CONE_EM) begin
      next.cone_em = word[CONE_W-1:0];
    end else if (idx == CW_CONE_HAD) begin
      next.cone_had = word[CONE_W-1:0];
    end else if (idx == CW_VTX_PT) begin
      next.vtx_pt_min = word[15:0];
      next.vtx_pt_max = word[31:16];
    end else if (idx == CW_VTX_SEL) begin
      next.vtx_qual_min = word[3:0];
      next.vtx_window = word[7:4];
    end else if (idx == CW_DZ_CUT) begin
      next.dz_cut = word[Z0_W-1:0];
    end else if (idx == CW_PU_CONE) begin
      next.cone_pu = word[CONE_W-1:0];
      next.dr2_min = word[16+:CONE_W];
    end else if (idx == CW_ALPHA_FLOOR) begin
      next.alpha_floor = word[15:0];
    end else if (idx == CW_MIN_WPT) begin
      next.min_wpt = word[15:0];
    end else if (idx >= CW_REGION_BASE && idx < CW_REGION_BASE + 4 * MAX_REGIONS) begin
      r = (idx - CW_REGION_BASE) / 4;
      case ((idx - CW_REGION_BASE) % 4)
        0: begin
          next.region[r].eta_lo = word[9:0];
          next.region[r].eta_hi = word[25:16];
        end
        1: begin
          next.region[r].phi_lo = word[9:0];
          next.region[r].phi_hi = word[25:16];
        end
        2: begin
          next.region[r].median = word[15:0];
          next.region[r].inv_rms = word[31:16];
        end
        default: ;
      endcase
    end else if (idx >= CW_RES_HAD_BASE && idx < CW_RES_EM_BASE) begin
      next.res_had[2*(idx-CW_RES_HAD_BASE)] = word[15:0];
      next.res_had[2*(idx-CW_RES_HAD_BASE)+1] = word[31:16];
    end else if (idx >= CW_RES_EM_BASE && idx < CW_WEIGHT_BASE) begin
      next.res_em[2*(idx-CW_RES_EM_BASE)] = word[15:0];
      next.res_em[2*(idx-CW_RES_EM_BASE)+1] = word[31:16];
    end else if (idx >= CW_WEIGHT_BASE) begin
      next.weight[2*(idx-CW_WEIGHT_BASE)] = word[WEIGHT_W-1:0];
      next.weight[2*(idx-CW_WEIGHT_BASE)+1] = word[16+:WEIGHT_W];
    end
    return next;
  endfunction

  // Words of a bank as read back
  function automatic logic [CFG_WORDS-1:0][31:0] dpf_cfg_words(input dpf_cfg_t cfg);
    logic [CFG_WORDS-1:0][31:0] words;
    for (int unsigned i = 0; i < CFG_WORDS; i++) begin
      words[i] = dpf_cfg_read(cfg, CFG_ADDR_W'(i));
    end
    return words;
  endfunction

  // Bits that exist in each word
  function automatic logic [CFG_WORDS-1:0][31:0] dpf_cfg_masks();
    dpf_cfg_t cfg;
    cfg = '1;
    return dpf_cfg_words(cfg);
  endfunction

  // Bank decode from its words, wiring only
  // Bits that do not exist are ignored.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic dpf_cfg_t dpf_cfg_decode(input logic [CFG_WORDS-1:0][31:0] words);
    dpf_cfg_t cfg;
    cfg.halo_eta = words[CW_HALO][7:0];
    cfg.halo_phi = words[CW_HALO][15:8];
    cfg.cone_mu = words[CW_CONE_MU][CONE_W-1:0];
    cfg.cone_em = words[CW_CONE_EM][CONE_W-1:0];
    cfg.cone_had = words[CW_CONE_HAD][CONE_W-1:0];
    cfg.vtx_pt_min = words[CW_VTX_PT][15:0];
    cfg.vtx_pt_max = words[CW_VTX_PT][31:16];
    cfg.vtx_qual_min = words[CW_VTX_SEL][3:0];
    cfg.vtx_window = words[CW_VTX_SEL][7:4];
    cfg.dz_cut = words[CW_DZ_CUT][Z0_W-1:0];
    cfg.cone_pu = words[CW_PU_CONE][CONE_W-1:0];
    cfg.dr2_min = words[CW_PU_CONE][16+:CONE_W];
    cfg.alpha_floor = words[CW_ALPHA_FLOOR][15:0];
    cfg.min_wpt = words[CW_MIN_WPT][15:0];
    for (int unsigned r = 0; r < MAX_REGIONS; r++) begin
      cfg.region[r].eta_lo = words[CW_REGION_BASE+4*r][9:0];
      cfg.region[r].eta_hi = words[CW_REGION_BASE+4*r][25:16];
      cfg.region[r].phi_lo = words[CW_REGION_BASE+4*r+1][9:0];
      cfg.region[r].phi_hi = words[CW_REGION_BASE+4*r+1][25:16];
      cfg.region[r].median = words[CW_REGION_BASE+4*r+2][15:0];
      cfg.region[r].inv_rms = words[CW_REGION_BASE+4*r+2][31:16];
    end
    for (int unsigned j = 0; j < RES_ENTRIES / 2; j++) begin
      cfg.res_had[2*j] = words[CW_RES_HAD_BASE+j][15:0];
      cfg.res_had[2*j+1] = words[CW_RES_HAD_BASE+j][31:16];
      cfg.res_em[2*j] = words[CW_RES_EM_BASE+j][15:0];
      cfg.res_em[2*j+1] = words[CW_RES_EM_BASE+j][31:16];
    end
    for (int unsigned j = 0; j < WEIGHT_ENTRIES / 2; j++) begin
      cfg.weight[2*j] = words[CW_WEIGHT_BASE+j][WEIGHT_W-1:0];
      cfg.weight[2*j+1] = words[CW_WEIGHT_BASE+j][16+:WEIGHT_W];
    end
    return cfg;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
