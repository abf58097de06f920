/* Prints the values of sw/dpf_calo_regs.h in the format of dump_calo_pkg.sv */
#include <stdio.h>

#include "dpf_calo_regs.h"

static void value(const char *name, unsigned v) { printf("%s 0x%08x\n", name, v); }

static void field(const char *name, unsigned word, unsigned shift, unsigned mask) {
  printf("F_%s 0x%08x 0x%08x 0x%08x\n", name, word, shift, mask);
}

int main(void) {
  char name[64];
  unsigned i;
  unsigned k;
  unsigned b;
  unsigned defaults[DPF_CALO_CFG_WORDS];
  unsigned masks[DPF_CALO_CFG_WORDS];
  static const char *scalars[] = {"ECAL_THR", "HCAL_THR", "EM_SEED_THR", "HAD_SEED_THR",
                                  "JET_SEED_THR", "HOE_MAX", "ISO_MAX", "JET_THR",
                                  "HT_MIN", "HT_ETA_MAX", "SECTOR_TOWER"};
  static const unsigned scalar_words[] = {DPF_CALO_CW_TOWER_THR, DPF_CALO_CW_TOWER_THR, DPF_CALO_CW_SEED_THR,
                                          DPF_CALO_CW_SEED_THR,  DPF_CALO_CW_JET_SEED,  DPF_CALO_CW_SHAPE,
                                          DPF_CALO_CW_SHAPE,     DPF_CALO_CW_JET_THR,   DPF_CALO_CW_HT,
                                          DPF_CALO_CW_HT,        DPF_CALO_CW_SECTOR};
  static const unsigned scalar_shifts[] = {
      DPF_CALO_CFG_ECAL_THR_SHIFT, DPF_CALO_CFG_HCAL_THR_SHIFT,    DPF_CALO_CFG_EM_SEED_THR_SHIFT,
      DPF_CALO_CFG_HAD_SEED_THR_SHIFT, DPF_CALO_CFG_JET_SEED_THR_SHIFT, DPF_CALO_CFG_HOE_MAX_SHIFT,
      DPF_CALO_CFG_ISO_MAX_SHIFT,  DPF_CALO_CFG_JET_THR_SHIFT,     DPF_CALO_CFG_HT_MIN_SHIFT,
      DPF_CALO_CFG_HT_ETA_MAX_SHIFT, DPF_CALO_CFG_SECTOR_TOWER_SHIFT};
  static const unsigned scalar_masks[] = {
      DPF_CALO_CFG_ECAL_THR_MASK, DPF_CALO_CFG_HCAL_THR_MASK,    DPF_CALO_CFG_EM_SEED_THR_MASK,
      DPF_CALO_CFG_HAD_SEED_THR_MASK, DPF_CALO_CFG_JET_SEED_THR_MASK, DPF_CALO_CFG_HOE_MAX_MASK,
      DPF_CALO_CFG_ISO_MAX_MASK,  DPF_CALO_CFG_JET_THR_MASK,     DPF_CALO_CFG_HT_MIN_MASK,
      DPF_CALO_CFG_HT_ETA_MAX_MASK, DPF_CALO_CFG_SECTOR_TOWER_MASK};
  static const unsigned scalar_defaults[] = {
      DPF_CALO_DEFAULT_ECAL_THR, DPF_CALO_DEFAULT_HCAL_THR, DPF_CALO_DEFAULT_EM_SEED_THR,
      DPF_CALO_DEFAULT_HAD_SEED_THR, DPF_CALO_DEFAULT_JET_SEED_THR, DPF_CALO_DEFAULT_HOE_MAX,
      DPF_CALO_DEFAULT_ISO_MAX, DPF_CALO_DEFAULT_JET_THR, DPF_CALO_DEFAULT_HT_MIN,
      DPF_CALO_DEFAULT_HT_ETA_MAX, DPF_CALO_DEFAULT_SECTOR_TOWER};
  static const unsigned edge_defaults[DPF_CALO_N_ET_EDGES] = {
      DPF_CALO_DEFAULT_ET_EDGE0, DPF_CALO_DEFAULT_ET_EDGE1, DPF_CALO_DEFAULT_ET_EDGE2, DPF_CALO_DEFAULT_ET_EDGE3,
      DPF_CALO_DEFAULT_ET_EDGE4, DPF_CALO_DEFAULT_ET_EDGE5, DPF_CALO_DEFAULT_ET_EDGE6};

  value("REG_ID", DPF_CALO_REG_ID);
  value("REG_BUILD0", DPF_CALO_REG_BUILD0);
  value("REG_BUILD1", DPF_CALO_REG_BUILD1);
  value("REG_CTRL", DPF_CALO_REG_CTRL);
  value("REG_STATUS", DPF_CALO_REG_STATUS);
  value("REG_EXPECTED_CRC", DPF_CALO_REG_EXPECTED_CRC);
  value("REG_LAST_CRC", DPF_CALO_REG_LAST_CRC);
  value("REG_IRQ_STATUS", DPF_CALO_REG_IRQ_STATUS);
  value("REG_IRQ_MASK", DPF_CALO_REG_IRQ_MASK);
  value("REG_CNT_EVENTS", DPF_CALO_REG_CNT_EVENTS);
  value("REG_CNT_DROPPED", DPF_CALO_REG_CNT_DROPPED);
  value("REG_CNT_MASKED", DPF_CALO_REG_CNT_MASKED);
  value("REG_CNT_SATURATED", DPF_CALO_REG_CNT_SATURATED);
  value("REG_CNT_EM_SENT", DPF_CALO_REG_CNT_EM_SENT);
  value("REG_CNT_EM_FAILED", DPF_CALO_REG_CNT_EM_FAILED);
  value("REG_CNT_HAD_SENT", DPF_CALO_REG_CNT_HAD_SENT);
  value("REG_CNT_JETS_FOUND", DPF_CALO_REG_CNT_JETS_FOUND);
  value("REG_CNT_JETS_BELOW", DPF_CALO_REG_CNT_JETS_BELOW);
  value("REG_CNT_JETS_SENT", DPF_CALO_REG_CNT_JETS_SENT);
  value("REG_CNT_JETS_TRUNCATED", DPF_CALO_REG_CNT_JETS_TRUNCATED);
  value("REG_CNT_TIMING", DPF_CALO_REG_CNT_TIMING);
  value("REG_CNT_APPLIED", DPF_CALO_REG_CNT_APPLIED);
  value("REG_CNT_COMMITS_REJECTED", DPF_CALO_REG_CNT_COMMITS_REJECTED);
  value("N_LINKS", DPF_CALO_N_LINKS);
  for (i = 0; i < DPF_CALO_N_LINKS; i++) {
    snprintf(name, sizeof name, "REG_CNT_LINK_%u", i);
    value(name, DPF_CALO_REG_CNT_LINK(i));
  }
  value("N_COUNTERS", (DPF_CALO_REG_CNT_LINK(DPF_CALO_N_LINKS - 1u) - DPF_CALO_REG_CNT_EVENTS) / 4u + 1u);
  value("SHADOW_BASE", DPF_CALO_SHADOW_BASE);
  value("LIVE_BASE", DPF_CALO_LIVE_BASE);
  value("SHADOW_LAST", DPF_CALO_SHADOW(DPF_CALO_CFG_WORDS - 1u));
  value("LIVE_LAST", DPF_CALO_LIVE(DPF_CALO_CFG_WORDS - 1u));
  value("CFG_WORDS", DPF_CALO_CFG_WORDS);
  value("BLOCK_ID", DPF_CALO_ID_VALUE);

  value("CTRL_COMMIT", DPF_CALO_CTRL_COMMIT);
  value("CTRL_CLEAR", DPF_CALO_CTRL_CLEAR_COUNTERS);
  value("ST_LOCKED", DPF_CALO_STATUS_LOCKED);
  value("ST_ID_LEARNED", DPF_CALO_STATUS_ID_LEARNED);
  value("ST_PENDING", DPF_CALO_STATUS_PENDING);
  value("ST_PHASE_SHIFT", DPF_CALO_STATUS_PHASE_SHIFT);
  value("ST_PHASE_MASK", DPF_CALO_STATUS_PHASE_MASK);
  value("ST_ACTIVE_BANK", DPF_CALO_STATUS_ACTIVE_BANK);
  value("ST_REJECTED", DPF_CALO_STATUS_REJECTED);
  value("ST_CORE_RESET", DPF_CALO_STATUS_CORE_RESET);
  value("ST_EPOCH_SHIFT", DPF_CALO_STATUS_EPOCH_SHIFT);
  value("ST_EPOCH_MASK", DPF_CALO_STATUS_EPOCH_MASK);
  value("PHASE_IDLE", DPF_CALO_PHASE_IDLE);
  value("PHASE_DRAIN", DPF_CALO_PHASE_DRAIN);
  value("PHASE_COPY", DPF_CALO_PHASE_COPY);
  value("PHASE_ORBIT", DPF_CALO_PHASE_ORBIT_WAIT);
  value("IRQ_APPLIED", DPF_CALO_IRQ_APPLIED);
  value("IRQ_REJECTED", DPF_CALO_IRQ_REJECTED);
  value("IRQ_LINK", DPF_CALO_IRQ_LINK);
  value("IRQ_TIMING", DPF_CALO_IRQ_TIMING);

  value("CW_TOWER_THR", DPF_CALO_CW_TOWER_THR);
  value("CW_SEED_THR", DPF_CALO_CW_SEED_THR);
  value("CW_JET_SEED", DPF_CALO_CW_JET_SEED);
  value("CW_SHAPE", DPF_CALO_CW_SHAPE);
  value("CW_JET_THR", DPF_CALO_CW_JET_THR);
  value("CW_HT", DPF_CALO_CW_HT);
  value("CW_SECTOR", DPF_CALO_CW_SECTOR);
  value("CW_EDGE_BASE", DPF_CALO_CW_EDGE_BASE);
  value("CW_MASK_BASE", DPF_CALO_CW_MASK_BASE);
  value("CW_CALIB_BASE", DPF_CALO_CW_CALIB_BASE);
  value("N_ET_EDGES", DPF_CALO_N_ET_EDGES);
  value("N_MASK_ROWS", DPF_CALO_N_MASK_ROWS);
  value("N_ETA_BINS", DPF_CALO_N_ETA_BINS);
  value("N_ET_BINS", DPF_CALO_N_ET_BINS);

  /* Field positions */
  for (k = 0; k < sizeof scalars / sizeof scalars[0]; k++) {
    field(scalars[k], scalar_words[k], scalar_shifts[k], scalar_masks[k]);
  }
  for (k = 0; k < DPF_CALO_N_ET_EDGES; k++) {
    snprintf(name, sizeof name, "ET_EDGE_%u", k);
    field(name, DPF_CALO_CW_EDGE(k), DPF_CALO_CFG_ET_EDGE_SHIFT, DPF_CALO_CFG_ET_EDGE_MASK);
  }
  for (i = 0; i < DPF_CALO_N_MASK_ROWS; i++) {
    snprintf(name, sizeof name, "MASK_%u", i);
    field(name, DPF_CALO_CW_MASK(i), DPF_CALO_CFG_MASK_SHIFT, DPF_CALO_CFG_MASK_MASK);
  }
  for (b = 0; b < DPF_CALO_N_ETA_BINS; b++) {
    for (k = 0; k < DPF_CALO_N_ET_BINS; k++) {
      snprintf(name, sizeof name, "CALIB_%u_%u", b, k);
      field(name, DPF_CALO_CW_CALIB(b, k), (k & 1u) ? DPF_CALO_CFG_CALIB_HI_SHIFT : DPF_CALO_CFG_CALIB_LO_SHIFT,
            (k & 1u) ? DPF_CALO_CFG_CALIB_HI_MASK : DPF_CALO_CFG_CALIB_LO_MASK);
    }
  }

  /* Reset value and stored bits of every word, assembled from the fields */
  for (i = 0; i < DPF_CALO_CFG_WORDS; i++) {
    defaults[i] = 0u;
    masks[i] = 0u;
  }
  for (k = 0; k < sizeof scalars / sizeof scalars[0]; k++) {
    defaults[scalar_words[k]] |= scalar_defaults[k] << scalar_shifts[k];
    masks[scalar_words[k]] |= scalar_masks[k];
  }
  for (k = 0; k < DPF_CALO_N_ET_EDGES; k++) {
    defaults[DPF_CALO_CW_EDGE(k)] |= edge_defaults[k] << DPF_CALO_CFG_ET_EDGE_SHIFT;
    masks[DPF_CALO_CW_EDGE(k)] |= DPF_CALO_CFG_ET_EDGE_MASK;
  }
  for (i = 0; i < DPF_CALO_N_MASK_ROWS; i++) {
    defaults[DPF_CALO_CW_MASK(i)] |= DPF_CALO_DEFAULT_MASK << DPF_CALO_CFG_MASK_SHIFT;
    masks[DPF_CALO_CW_MASK(i)] |= DPF_CALO_CFG_MASK_MASK;
  }
  for (b = 0; b < DPF_CALO_N_ETA_BINS; b++) {
    for (k = 0; k < DPF_CALO_N_ET_BINS; k++) {
      unsigned shift = (k & 1u) ? DPF_CALO_CFG_CALIB_HI_SHIFT : DPF_CALO_CFG_CALIB_LO_SHIFT;
      defaults[DPF_CALO_CW_CALIB(b, k)] |= DPF_CALO_DEFAULT_CALIB << shift;
      masks[DPF_CALO_CW_CALIB(b, k)] |= (k & 1u) ? DPF_CALO_CFG_CALIB_HI_MASK : DPF_CALO_CFG_CALIB_LO_MASK;
    }
  }
  for (i = 0; i < DPF_CALO_CFG_WORDS; i++) {
    printf("W_%u 0x%08x 0x%08x\n", i, defaults[i], masks[i]);
  }
  return 0;
}
