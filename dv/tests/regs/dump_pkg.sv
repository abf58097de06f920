// Prints the register map and word layout of dpf_pkg in the format of check_regs.c
module dump_pkg;
  import dpf_pkg::*;

  // Word and mask of one field, found by setting it alone and reading every word back
  function automatic void field(input string name, input dpf_cfg_t cfg);
    int unsigned hits;
    int unsigned word;
    int unsigned shift;
    logic [31:0] mask;
    hits = 0;
    word = 0;
    mask = '0;
    for (int unsigned i = 0; i < CFG_WORDS; i++) begin
      if (dpf_cfg_read(cfg, CFG_ADDR_W'(i)) != '0) begin
        hits++;
        word = i;
        mask = dpf_cfg_read(cfg, CFG_ADDR_W'(i));
      end
    end
    shift = 0;
    while (shift < 32 && !mask[shift]) shift++;
    if (hits == 1) begin
      $display("F_%s 0x%08x 0x%08x 0x%08x", name, word, shift, mask);
    end else begin
      $display("F_%s found in %0d words", name, hits);
    end
  endfunction

  function automatic void value(input string name, input longint unsigned v);
    $display("%s 0x%08x", name, 32'(v));
  endfunction

  initial begin
    dpf_cfg_t cfg;
    int unsigned res_entries[5];
    int unsigned weight_entries[5];

    res_entries = '{0, 1, 2, 62, 63};
    weight_entries = '{0, 1, 2, 254, 255};

    value("REG_ID", REG_ID);
    value("REG_BUILD0", REG_BUILD0);
    value("REG_BUILD1", REG_BUILD1);
    value("REG_CTRL", REG_CTRL);
    value("REG_STATUS", REG_STATUS);
    value("REG_EXPECTED_CRC", REG_EXPECTED_CRC);
    value("REG_LAST_CRC", REG_LAST_CRC);
    value("REG_IRQ_STATUS", REG_IRQ_STATUS);
    value("REG_IRQ_MASK", REG_IRQ_MASK);
    value("REG_CNT_EVENTS", REG_CNT_EVENTS);
    value("REG_CNT_DROPS", REG_CNT_DROPS);
    value("REG_CNT_OUTSIDE", REG_CNT_OUTSIDE);
    value("REG_CNT_REGZ_TRUNC", REG_CNT_REGZ_TRUNC);
    value("REG_CNT_REGION_TRUNC", REG_CNT_REGION_TRUNC);
    value("REG_CNT_SECTOR_TRUNC", REG_CNT_SECTOR_TRUNC);
    value("REG_CNT_PILEUP", REG_CNT_PILEUP);
    value("REG_CNT_TIMING", REG_CNT_TIMING);
    value("REG_CNT_APPLIED", REG_CNT_APPLIED);
    value("REG_CNT_REJECTED", REG_CNT_REJECTED);
    value("N_LINKS", N_LINKS);
    for (int unsigned l = 0; l < N_LINKS; l++) begin
      value($sformatf("REG_CNT_LINK_%0d", l), REG_CNT_LINK_BASE + 4 * l);
    end
    value("REG_CNT_BOUNDARY", REG_CNT_BOUNDARY);
    value("SHADOW_BASE", SHADOW_BASE);
    value("LIVE_BASE", LIVE_BASE);
    value("SHADOW_LAST", SHADOW_BASE + 4 * (CFG_WORDS - 1));
    value("LIVE_LAST", LIVE_BASE + 4 * (CFG_WORDS - 1));
    value("CFG_WORDS", CFG_WORDS);
    value("BLOCK_ID", BLOCK_ID);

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

    value("CW_HALO", CW_HALO);
    value("CW_CONE_MU", CW_CONE_MU);
    value("CW_CONE_EM", CW_CONE_EM);
    value("CW_CONE_HAD", CW_CONE_HAD);
    value("CW_VTX_PT", CW_VTX_PT);
    value("CW_VTX_SEL", CW_VTX_SEL);
    value("CW_DZ_CUT", CW_DZ_CUT);
    value("CW_PU_CONE", CW_PU_CONE);
    value("CW_ALPHA_FLOOR", CW_ALPHA_FLOOR);
    value("CW_MIN_WPT", CW_MIN_WPT);
    value("CW_REGION_BASE", CW_REGION_BASE);
    value("CW_RES_HAD_BASE", CW_RES_HAD_BASE);
    value("CW_RES_EM_BASE", CW_RES_EM_BASE);
    value("CW_WEIGHT_BASE", CW_WEIGHT_BASE);
    value("MAX_REGIONS", MAX_REGIONS);
    value("RES_ENTRIES", RES_ENTRIES);
    value("WEIGHT_ENTRIES", WEIGHT_ENTRIES);

    cfg = '0;
    cfg.halo_eta = '1;
    field("HALO_ETA", cfg);
    cfg = '0;
    cfg.halo_phi = '1;
    field("HALO_PHI", cfg);
    cfg = '0;
    cfg.cone_mu = '1;
    field("CONE_MU", cfg);
    cfg = '0;
    cfg.cone_em = '1;
    field("CONE_EM", cfg);
    cfg = '0;
    cfg.cone_had = '1;
    field("CONE_HAD", cfg);
    cfg = '0;
    cfg.vtx_pt_min = '1;
    field("VTX_PT_MIN", cfg);
    cfg = '0;
    cfg.vtx_pt_max = '1;
    field("VTX_PT_MAX", cfg);
    cfg = '0;
    cfg.vtx_qual_min = '1;
    field("VTX_QUAL_MIN", cfg);
    cfg = '0;
    cfg.vtx_window = '1;
    field("VTX_WINDOW", cfg);
    cfg = '0;
    cfg.dz_cut = '1;
    field("DZ_CUT", cfg);
    cfg = '0;
    cfg.cone_pu = '1;
    field("CONE_PU", cfg);
    cfg = '0;
    cfg.dr2_min = '1;
    field("DR2_MIN", cfg);
    cfg = '0;
    cfg.alpha_floor = '1;
    field("ALPHA_FLOOR", cfg);
    cfg = '0;
    cfg.min_wpt = '1;
    field("MIN_WPT", cfg);

    for (int unsigned r = 0; r < MAX_REGIONS; r++) begin
      cfg = '0;
      cfg.region[r].eta_lo = '1;
      field($sformatf("ETA_LO_%0d", r), cfg);
      cfg = '0;
      cfg.region[r].eta_hi = '1;
      field($sformatf("ETA_HI_%0d", r), cfg);
      cfg = '0;
      cfg.region[r].phi_lo = '1;
      field($sformatf("PHI_LO_%0d", r), cfg);
      cfg = '0;
      cfg.region[r].phi_hi = '1;
      field($sformatf("PHI_HI_%0d", r), cfg);
      cfg = '0;
      cfg.region[r].median = '1;
      field($sformatf("MEDIAN_%0d", r), cfg);
      cfg = '0;
      cfg.region[r].inv_rms = '1;
      field($sformatf("INV_RMS_%0d", r), cfg);
    end

    foreach (res_entries[k]) begin
      cfg = '0;
      cfg.res_had[res_entries[k]] = '1;
      field($sformatf("RES_HAD_%0d", res_entries[k]), cfg);
      cfg = '0;
      cfg.res_em[res_entries[k]] = '1;
      field($sformatf("RES_EM_%0d", res_entries[k]), cfg);
    end
    foreach (weight_entries[k]) begin
      cfg = '0;
      cfg.weight[weight_entries[k]] = '1;
      field($sformatf("WEIGHT_%0d", weight_entries[k]), cfg);
    end
    $finish;
  end
endmodule
