// Prints the register map and word layout of dpf_tf_pkg in the format of check_tf_regs.c
module dump_tf_pkg;
  import dpf_base_pkg::*;
  import dpf_tf_pkg::*;

  localparam int unsigned SCALARS = 8;
  localparam int unsigned WINDOW_FIELDS = 16;
  localparam int unsigned WEIGHT_FIELDS = 8;
  localparam int unsigned FIELDS = SCALARS + 2 * N_LAYERS + WINDOW_FIELDS + WEIGHT_FIELDS;

  // Sampled window entries and weights: layers 0 and 5, entries 0, 1, 14 and 15; patterns 0 and 21, weights 0, 1,
  // 22 and 23
  function automatic int unsigned sample_layer(input int unsigned s);
    return (s < 4) ? 0 : N_LAYERS - 1;
  endfunction

  function automatic int unsigned sample_entry(input int unsigned s);
    int unsigned entries[4] = '{0, 1, BEND_ENTRIES - 2, BEND_ENTRIES - 1};
    return entries[s%4];
  endfunction

  function automatic int unsigned sample_pattern(input int unsigned s);
    return (s < 4) ? 0 : N_PATTERNS - 1;
  endfunction

  function automatic int unsigned sample_weight(input int unsigned s);
    int unsigned weights[4] = '{0, 1, N_WEIGHTS - 2, N_WEIGHTS - 1};
    return weights[s%4];
  endfunction

  function automatic string field_name(input int unsigned k);
    string scalars[SCALARS] = '{"KR", "R_T", "X_STEP", "MIN_LAYERS", "DUP_ENABLE", "CHI2_CUT", "Z0_MAX", "SECTOR_PHI"};
    string bound;
    int unsigned s;
    if (k < SCALARS) return scalars[k];
    if (k < SCALARS + N_LAYERS) return $sformatf("E_SHIFT_%0d", k - SCALARS);
    if (k < SCALARS + 2 * N_LAYERS) return $sformatf("F_SHIFT_%0d", k - SCALARS - N_LAYERS);
    if (k < SCALARS + 2 * N_LAYERS + WINDOW_FIELDS) begin
      s = k - SCALARS - 2 * N_LAYERS;
      if (s % 2 == 0) bound = "FIRST";
      else bound = "LAST";
      return $sformatf("%s_%0d_%0d", bound, sample_layer(s / 2), sample_entry(s / 2));
    end
    s = k - SCALARS - 2 * N_LAYERS - WINDOW_FIELDS;
    return $sformatf("WEIGHT_%0d_%0d", sample_pattern(s), sample_weight(s));
  endfunction

  // Whether field k of a decoded bank is nonzero
  function automatic bit field_set(input dpf_tf_cfg_t cfg, input int unsigned k);
    int unsigned s;
    case (k)
      0: return cfg.kr != '0;
      1: return cfg.r_t != '0;
      2: return cfg.x_step != '0;
      3: return cfg.min_layers != '0;
      4: return cfg.dup_enable != '0;
      5: return cfg.chi2_cut != '0;
      6: return cfg.z0_max != '0;
      7: return cfg.sector_phi != '0;
      default: ;
    endcase
    if (k < SCALARS + N_LAYERS) return cfg.e_shift[k-SCALARS] != '0;
    if (k < SCALARS + 2 * N_LAYERS) return cfg.f_shift[k-SCALARS-N_LAYERS] != '0;
    if (k < SCALARS + 2 * N_LAYERS + WINDOW_FIELDS) begin
      s = k - SCALARS - 2 * N_LAYERS;
      if (s % 2 == 0) return cfg.window[sample_layer(s/2)][sample_entry(s/2)].first != '0;
      return cfg.window[sample_layer(s/2)][sample_entry(s/2)].last != '0;
    end
    s = k - SCALARS - 2 * N_LAYERS - WINDOW_FIELDS;
    return cfg.weight[sample_pattern(s)][sample_weight(s)] != '0;
  endfunction

  function automatic void value(input string name, input longint unsigned v);
    $display("%s 0x%08x", name, 32'(v));
  endfunction

  initial begin
    logic [TF_CFG_WORDS-1:0][31:0] words;
    dpf_tf_cfg_t cfg;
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
    value("REG_CNT_EVENTS", REG_CNT_EVENTS + 4 * TC_EVENTS);
    value("REG_CNT_DROPPED", REG_CNT_EVENTS + 4 * TC_DROPPED);
    value("REG_CNT_OVERFLOW", REG_CNT_EVENTS + 4 * TC_OVERFLOW);
    value("REG_CNT_CANDIDATES", REG_CNT_EVENTS + 4 * TC_CANDIDATES);
    value("REG_CNT_TRUNCATED", REG_CNT_EVENTS + 4 * TC_TRUNCATED);
    value("REG_CNT_REJECTED", REG_CNT_EVENTS + 4 * TC_REJECTED);
    value("REG_CNT_DUPLICATES", REG_CNT_EVENTS + 4 * TC_DUPLICATES);
    value("REG_CNT_TRACKS", REG_CNT_EVENTS + 4 * TC_TRACKS);
    value("REG_CNT_TIMING", REG_CNT_EVENTS + 4 * TC_TIMING);
    value("REG_CNT_APPLIED", REG_CNT_EVENTS + 4 * TC_APPLIED);
    value("REG_CNT_COMMITS_REJECTED", REG_CNT_EVENTS + 4 * TC_COMMITS_REJECTED);
    value("N_LINKS", N_LAYERS);
    for (int unsigned l = 0; l < N_LAYERS; l++) begin
      value($sformatf("REG_CNT_LINK_%0d", l), REG_CNT_EVENTS + 4 * (TC_LINK_BASE + l));
    end
    value("N_COUNTERS", TF_N_COUNTERS);
    value("SHADOW_BASE", 1 << (TF_APB_ADDR_W - 2));
    value("LIVE_BASE", 2 << (TF_APB_ADDR_W - 2));
    value("SHADOW_LAST", (1 << (TF_APB_ADDR_W - 2)) + 4 * (TF_CFG_WORDS - 1));
    value("LIVE_LAST", (2 << (TF_APB_ADDR_W - 2)) + 4 * (TF_CFG_WORDS - 1));
    value("CFG_WORDS", TF_CFG_WORDS);
    value("BLOCK_ID", TF_BLOCK_ID);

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

    value("CW_KR", TW_KR);
    value("CW_R_T", TW_R_T);
    value("CW_X_STEP", TW_X_STEP);
    value("CW_CONTROL", TW_CONTROL);
    value("CW_CHI2_CUT", TW_CHI2_CUT);
    value("CW_Z0_MAX", TW_Z0_MAX);
    value("CW_SECTOR_PHI", TW_SECTOR_PHI);
    value("CW_E_SHIFT", TW_E_SHIFT);
    value("CW_F_SHIFT", TW_F_SHIFT);
    value("CW_WINDOW_BASE", TW_WINDOW_BASE);
    value("CW_WEIGHT_BASE", TW_WEIGHT_BASE);
    value("N_LAYERS", N_LAYERS);
    value("BEND_ENTRIES", BEND_ENTRIES);
    value("N_PATTERNS", N_PATTERNS);
    value("N_WEIGHTS", N_WEIGHTS);

    // Each field's word and mask, found by decoding every single-bit word
    for (int unsigned k = 0; k < FIELDS; k++) begin
      word[k] = 0;
      hits[k] = 0;
      mask[k] = '0;
    end
    for (int unsigned i = 0; i < TF_CFG_WORDS; i++) begin
      for (int unsigned b = 0; b < 32; b++) begin
        for (int unsigned j = 0; j < TF_CFG_WORDS; j++) begin
          words[j] = '0;
        end
        words[i][b] = 1'b1;
        cfg = dpf_tf_cfg_decode(words);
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
    $finish;
  end
endmodule
