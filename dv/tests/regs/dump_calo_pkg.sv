// Prints the register map and word layout of dpf_calo_pkg in the format of check_calo_regs.c
module dump_calo_pkg;
  import dpf_base_pkg::*;
  import dpf_calo_pkg::*;

  localparam int unsigned SCALARS = 11;
  localparam int unsigned MASK_FIELDS = MAX_ETA;
  localparam int unsigned CALIB_FIELDS = ETA_BINS * ET_BINS;
  localparam int unsigned FIELDS = SCALARS + ET_EDGES + MASK_FIELDS + CALIB_FIELDS;

  function automatic string field_name(input int unsigned k);
    string scalars[SCALARS] = '{
        "ECAL_THR",
        "HCAL_THR",
        "EM_SEED_THR",
        "HAD_SEED_THR",
        "JET_SEED_THR",
        "HOE_MAX",
        "ISO_MAX",
        "JET_THR",
        "HT_MIN",
        "HT_ETA_MAX",
        "SECTOR_TOWER"
    };
    int unsigned s;
    if (k < SCALARS) return scalars[k];
    if (k < SCALARS + ET_EDGES) return $sformatf("ET_EDGE_%0d", k - SCALARS);
    if (k < SCALARS + ET_EDGES + MASK_FIELDS) return $sformatf("MASK_%0d", k - SCALARS - ET_EDGES);
    s = k - SCALARS - ET_EDGES - MASK_FIELDS;
    return $sformatf("CALIB_%0d_%0d", s / ET_BINS, s % ET_BINS);
  endfunction

  // Whether field k of a decoded bank is nonzero
  function automatic bit field_set(input dpf_calo_cfg_t cfg, input int unsigned k);
    int unsigned s;
    case (k)
      0: return cfg.ecal_thr != '0;
      1: return cfg.hcal_thr != '0;
      2: return cfg.em_seed_thr != '0;
      3: return cfg.had_seed_thr != '0;
      4: return cfg.jet_seed_thr != '0;
      5: return cfg.hoe_max != '0;
      6: return cfg.iso_max != '0;
      7: return cfg.jet_thr != '0;
      8: return cfg.ht_min != '0;
      9: return cfg.ht_eta_max != '0;
      10: return cfg.sector_tower != '0;
      default: ;
    endcase
    if (k < SCALARS + ET_EDGES) return cfg.et_edge[k-SCALARS] != '0;
    if (k < SCALARS + ET_EDGES + MASK_FIELDS) return cfg.mask[k-SCALARS-ET_EDGES] != '0;
    s = k - SCALARS - ET_EDGES - MASK_FIELDS;
    return cfg.calib[s/ET_BINS][s%ET_BINS] != '0;
  endfunction

  function automatic void value(input string name, input longint unsigned v);
    $display("%s 0x%08x", name, 32'(v));
  endfunction

  initial begin
    logic [CALO_CFG_WORDS-1:0][31:0] words;
    logic [CALO_CFG_WORDS-1:0][31:0] defaults;
    dpf_calo_cfg_t cfg;
    int unsigned word[FIELDS];
    int unsigned hits[FIELDS];
    logic [31:0] mask[FIELDS];
    int unsigned shift;

    value("REG_ID", REG_ID);
    value("REG_BUILD0", REG_BUILD0);
    value("REG_BUILD1", REG_BUILD1);
    value("REG_CTRL", REG_CTRL);
    value("REG_STATUS", REG_STATUS);
    value("REG_EXPECTED_CRC", REG_EXPECTED_CRC);
    value("REG_LAST_CRC", REG_LAST_CRC);
    value("REG_IRQ_STATUS", REG_IRQ_STATUS);
    value("REG_IRQ_MASK", REG_IRQ_MASK);
    value("REG_CNT_EVENTS", REG_CNT_EVENTS + 4 * CC_EVENTS);
    value("REG_CNT_DROPPED", REG_CNT_EVENTS + 4 * CC_DROPPED);
    value("REG_CNT_MASKED", REG_CNT_EVENTS + 4 * CC_MASKED);
    value("REG_CNT_SATURATED", REG_CNT_EVENTS + 4 * CC_SATURATED);
    value("REG_CNT_EM_SENT", REG_CNT_EVENTS + 4 * CC_EM_SENT);
    value("REG_CNT_EM_FAILED", REG_CNT_EVENTS + 4 * CC_EM_FAILED);
    value("REG_CNT_HAD_SENT", REG_CNT_EVENTS + 4 * CC_HAD_SENT);
    value("REG_CNT_JETS_FOUND", REG_CNT_EVENTS + 4 * CC_JETS_FOUND);
    value("REG_CNT_JETS_BELOW", REG_CNT_EVENTS + 4 * CC_JETS_BELOW);
    value("REG_CNT_JETS_SENT", REG_CNT_EVENTS + 4 * CC_JETS_SENT);
    value("REG_CNT_JETS_TRUNCATED", REG_CNT_EVENTS + 4 * CC_JETS_TRUNCATED);
    value("REG_CNT_TIMING", REG_CNT_EVENTS + 4 * CC_TIMING);
    value("REG_CNT_APPLIED", REG_CNT_EVENTS + 4 * CC_APPLIED);
    value("REG_CNT_COMMITS_REJECTED", REG_CNT_EVENTS + 4 * CC_COMMITS_REJECTED);
    value("N_LINKS", CALO_LINKS);
    for (int unsigned l = 0; l < CALO_LINKS; l++) begin
      value($sformatf("REG_CNT_LINK_%0d", l), REG_CNT_EVENTS + 4 * (CC_LINK_BASE + l));
    end
    value("N_COUNTERS", CALO_N_COUNTERS);
    value("SHADOW_BASE", 1 << (CALO_APB_ADDR_W - 2));
    value("LIVE_BASE", 2 << (CALO_APB_ADDR_W - 2));
    value("SHADOW_LAST", (1 << (CALO_APB_ADDR_W - 2)) + 4 * (CALO_CFG_WORDS - 1));
    value("LIVE_LAST", (2 << (CALO_APB_ADDR_W - 2)) + 4 * (CALO_CFG_WORDS - 1));
    value("CFG_WORDS", CALO_CFG_WORDS);
    value("BLOCK_ID", CALO_BLOCK_ID);

    value("CTRL_COMMIT", 1 << CTRL_COMMIT);
    value("CTRL_CLEAR", 1 << CTRL_CLEAR);
    value("ST_LOCKED", 1 << ST_LOCKED);
    value("ST_ID_LEARNED", 1 << ST_ID_LEARNED);
    value("ST_PENDING", 1 << ST_PENDING);
    value("ST_PHASE_SHIFT", ST_PHASE_LSB);
    value("ST_PHASE_MASK", ((1 << $bits(dpf_commit_phase_e)) - 1) << ST_PHASE_LSB);
    value("ST_ACTIVE_BANK", 1 << ST_ACTIVE_BANK);
    value("ST_REJECTED", 1 << ST_REJECTED);
    value("ST_CORE_RESET", 1 << ST_CORE_RESET);
    value("ST_EPOCH_SHIFT", ST_EPOCH_LSB);
    value("ST_EPOCH_MASK", ((1 << EPOCH_W) - 1) << ST_EPOCH_LSB);
    value("PHASE_IDLE", COMMIT_IDLE);
    value("PHASE_DRAIN", COMMIT_DRAIN);
    value("PHASE_COPY", COMMIT_COPY);
    value("PHASE_ORBIT", COMMIT_ORBIT);
    value("IRQ_APPLIED", 1 << IRQ_APPLIED);
    value("IRQ_REJECTED", 1 << IRQ_REJECTED);
    value("IRQ_LINK", 1 << IRQ_LINK);
    value("IRQ_TIMING", 1 << IRQ_TIMING);

    value("CW_TOWER_THR", CW_TOWER_THR);
    value("CW_SEED_THR", CW_SEED_THR);
    value("CW_JET_SEED", CW_JET_SEED);
    value("CW_SHAPE", CW_SHAPE);
    value("CW_JET_THR", CW_JET_THR);
    value("CW_HT", CW_HT);
    value("CW_SECTOR", CW_SECTOR);
    value("CW_EDGE_BASE", CW_EDGE_BASE);
    value("CW_MASK_BASE", CW_MASK_BASE);
    value("CW_CALIB_BASE", CW_CALIB_BASE);
    value("N_ET_EDGES", ET_EDGES);
    value("N_MASK_ROWS", MAX_ETA);
    value("N_ETA_BINS", ETA_BINS);
    value("N_ET_BINS", ET_BINS);

    // Each field's word and mask, found by decoding every single-bit word
    for (int unsigned k = 0; k < FIELDS; k++) begin
      word[k] = 0;
      hits[k] = 0;
      mask[k] = '0;
    end
    for (int unsigned i = 0; i < CALO_CFG_WORDS; i++) begin
      for (int unsigned b = 0; b < 32; b++) begin
        for (int unsigned j = 0; j < CALO_CFG_WORDS; j++) begin
          words[j] = '0;
        end
        words[i][b] = 1'b1;
        cfg = dpf_calo_cfg_decode(words);
        for (int unsigned k = 0; k < FIELDS; k++) begin
          if (field_set(cfg, k)) begin
            if (hits[k] == 0 || word[k] != i) hits[k]++;
            word[k] = i;
            mask[k][b] = 1'b1;
          end
        end
      end
    end

    for (int unsigned k = 0; k < FIELDS; k++) begin
      if (hits[k] == 1) begin
        shift = 0;
        while (shift < 32 && !mask[k][shift]) shift++;
        $display("F_%s 0x%08x 0x%08x 0x%08x", field_name(k), word[k], shift, mask[k]);
      end else begin
        $display("F_%s found in %0d words", field_name(k), hits[k]);
      end
    end

    // Reset value and stored bits of every word
    defaults = dpf_calo_cfg_defaults();
    for (int unsigned i = 0; i < CALO_CFG_WORDS; i++) begin
      $display("W_%0d 0x%08x 0x%08x", i, defaults[i], dpf_calo_word_mask(i));
    end
    $finish;
  end
endmodule
