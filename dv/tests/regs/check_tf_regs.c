/* Prints the values of sw/dpf_tf_regs.h in the format of dump_tf_pkg.sv */
#include <stdio.h>

#include "dpf_tf_regs.h"

static void value(const char *name, unsigned v) { printf("%s 0x%08x\n", name, v); }

static void field(const char *name, unsigned word, unsigned shift, unsigned mask) {
  printf("F_%s 0x%08x 0x%08x 0x%08x\n", name, word, shift, mask);
}

int main(void) {
  char name[64];
  unsigned l;
  unsigned k;
  static const char *scalars[] = {"KR",       "R_T",    "X_STEP",    "MIN_LAYERS",
                                  "DUP_ENABLE", "CHI2_CUT", "Z0_MAX", "SECTOR_PHI"};
  static const unsigned scalar_words[] = {DPF_TF_CW_KR,      DPF_TF_CW_R_T,      DPF_TF_CW_X_STEP,
                                          DPF_TF_CW_CONTROL, DPF_TF_CW_CONTROL,  DPF_TF_CW_CHI2_CUT,
                                          DPF_TF_CW_Z0_MAX,  DPF_TF_CW_SECTOR_PHI};
  static const unsigned scalar_shifts[] = {DPF_TF_CFG_KR_SHIFT,         DPF_TF_CFG_R_T_SHIFT,
                                           DPF_TF_CFG_X_STEP_SHIFT,     DPF_TF_CFG_MIN_LAYERS_SHIFT,
                                           DPF_TF_CFG_DUP_ENABLE_SHIFT, DPF_TF_CFG_CHI2_CUT_SHIFT,
                                           DPF_TF_CFG_Z0_MAX_SHIFT,     DPF_TF_CFG_SECTOR_PHI_SHIFT};
  static const unsigned scalar_masks[] = {DPF_TF_CFG_KR_MASK,         DPF_TF_CFG_R_T_MASK,
                                          DPF_TF_CFG_X_STEP_MASK,     DPF_TF_CFG_MIN_LAYERS_MASK,
                                          DPF_TF_CFG_DUP_ENABLE_MASK, DPF_TF_CFG_CHI2_CUT_MASK,
                                          DPF_TF_CFG_Z0_MAX_MASK,     DPF_TF_CFG_SECTOR_PHI_MASK};
  static const unsigned layers[] = {0u, DPF_TF_N_LAYERS - 1u};
  static const unsigned entries[] = {0u, 1u, DPF_TF_BEND_ENTRIES - 2u, DPF_TF_BEND_ENTRIES - 1u};
  static const unsigned patterns[] = {0u, DPF_TF_N_PATTERNS - 1u};
  static const unsigned weights[] = {0u, 1u, DPF_TF_N_WEIGHTS - 2u, DPF_TF_N_WEIGHTS - 1u};

  value("REG_ID", DPF_TF_REG_ID);
  value("REG_BUILD0", DPF_TF_REG_BUILD0);
  value("REG_BUILD1", DPF_TF_REG_BUILD1);
  value("REG_CTRL", DPF_TF_REG_CTRL);
  value("REG_STATUS", DPF_TF_REG_STATUS);
  value("REG_EXPECTED_CRC", DPF_TF_REG_EXPECTED_CRC);
  value("REG_LAST_CRC", DPF_TF_REG_LAST_CRC);
  value("REG_IRQ_STATUS", DPF_TF_REG_IRQ_STATUS);
  value("REG_IRQ_MASK", DPF_TF_REG_IRQ_MASK);
  value("REG_CNT_EVENTS", DPF_TF_REG_CNT_EVENTS);
  value("REG_CNT_DROPPED", DPF_TF_REG_CNT_DROPPED);
  value("REG_CNT_OVERFLOW", DPF_TF_REG_CNT_OVERFLOW);
  value("REG_CNT_CANDIDATES", DPF_TF_REG_CNT_CANDIDATES);
  value("REG_CNT_TRUNCATED", DPF_TF_REG_CNT_TRUNCATED);
  value("REG_CNT_REJECTED", DPF_TF_REG_CNT_REJECTED);
  value("REG_CNT_DUPLICATES", DPF_TF_REG_CNT_DUPLICATES);
  value("REG_CNT_TRACKS", DPF_TF_REG_CNT_TRACKS);
  value("REG_CNT_TIMING", DPF_TF_REG_CNT_TIMING);
  value("REG_CNT_APPLIED", DPF_TF_REG_CNT_APPLIED);
  value("REG_CNT_COMMITS_REJECTED", DPF_TF_REG_CNT_COMMITS_REJECTED);
  value("N_LINKS", DPF_TF_N_LINKS);
  for (l = 0; l < DPF_TF_N_LINKS; l++) {
    snprintf(name, sizeof name, "REG_CNT_LINK_%u", l);
    value(name, DPF_TF_REG_CNT_LINK(l));
  }
  value("N_COUNTERS", (DPF_TF_REG_CNT_LINK(DPF_TF_N_LINKS - 1u) - DPF_TF_REG_CNT_EVENTS) / 4u + 1u);
  value("SHADOW_BASE", DPF_TF_SHADOW_BASE);
  value("LIVE_BASE", DPF_TF_LIVE_BASE);
  value("SHADOW_LAST", DPF_TF_SHADOW(DPF_TF_CFG_WORDS - 1u));
  value("LIVE_LAST", DPF_TF_LIVE(DPF_TF_CFG_WORDS - 1u));
  value("CFG_WORDS", DPF_TF_CFG_WORDS);
  value("BLOCK_ID", DPF_TF_ID_VALUE);

  value("CTRL_COMMIT", DPF_TF_CTRL_COMMIT);
  value("CTRL_CLEAR", DPF_TF_CTRL_CLEAR_COUNTERS);
  value("ST_LOCKED", DPF_TF_STATUS_LOCKED);
  value("ST_ID_LEARNED", DPF_TF_STATUS_ID_LEARNED);
  value("ST_PENDING", DPF_TF_STATUS_PENDING);
  value("ST_PHASE_SHIFT", DPF_TF_STATUS_PHASE_SHIFT);
  value("ST_PHASE_MASK", DPF_TF_STATUS_PHASE_MASK);
  value("ST_ACTIVE_BANK", DPF_TF_STATUS_ACTIVE_BANK);
  value("ST_REJECTED", DPF_TF_STATUS_REJECTED);
  value("ST_CORE_RESET", DPF_TF_STATUS_CORE_RESET);
  value("ST_EPOCH_SHIFT", DPF_TF_STATUS_EPOCH_SHIFT);
  value("ST_EPOCH_MASK", DPF_TF_STATUS_EPOCH_MASK);
  value("PHASE_IDLE", DPF_TF_PHASE_IDLE);
  value("PHASE_DRAIN", DPF_TF_PHASE_DRAIN);
  value("PHASE_COPY", DPF_TF_PHASE_COPY);
  value("PHASE_ORBIT", DPF_TF_PHASE_ORBIT_WAIT);
  value("IRQ_APPLIED", DPF_TF_IRQ_APPLIED);
  value("IRQ_REJECTED", DPF_TF_IRQ_REJECTED);
  value("IRQ_LINK", DPF_TF_IRQ_LINK);
  value("IRQ_TIMING", DPF_TF_IRQ_TIMING);

  value("CW_KR", DPF_TF_CW_KR);
  value("CW_R_T", DPF_TF_CW_R_T);
  value("CW_X_STEP", DPF_TF_CW_X_STEP);
  value("CW_CONTROL", DPF_TF_CW_CONTROL);
  value("CW_CHI2_CUT", DPF_TF_CW_CHI2_CUT);
  value("CW_Z0_MAX", DPF_TF_CW_Z0_MAX);
  value("CW_SECTOR_PHI", DPF_TF_CW_SECTOR_PHI);
  value("CW_E_SHIFT", DPF_TF_CW_E_SHIFT);
  value("CW_F_SHIFT", DPF_TF_CW_F_SHIFT);
  value("CW_WINDOW_BASE", DPF_TF_CW_WINDOW_BASE);
  value("CW_WEIGHT_BASE", DPF_TF_CW_WEIGHT_BASE);
  value("N_LAYERS", DPF_TF_N_LAYERS);
  value("BEND_ENTRIES", DPF_TF_BEND_ENTRIES);
  value("N_PATTERNS", DPF_TF_N_PATTERNS);
  value("N_WEIGHTS", DPF_TF_N_WEIGHTS);

  for (k = 0; k < sizeof scalars / sizeof scalars[0]; k++) {
    field(scalars[k], scalar_words[k], scalar_shifts[k], scalar_masks[k]);
  }
  for (l = 0; l < DPF_TF_N_LAYERS; l++) {
    snprintf(name, sizeof name, "E_SHIFT_%u", l);
    field(name, DPF_TF_CW_E_SHIFT, DPF_TF_CFG_SHIFT_SHIFT(l), DPF_TF_CFG_SHIFT_MASK(l));
  }
  for (l = 0; l < DPF_TF_N_LAYERS; l++) {
    snprintf(name, sizeof name, "F_SHIFT_%u", l);
    field(name, DPF_TF_CW_F_SHIFT, DPF_TF_CFG_SHIFT_SHIFT(l), DPF_TF_CFG_SHIFT_MASK(l));
  }
  for (l = 0; l < sizeof layers / sizeof layers[0]; l++) {
    for (k = 0; k < sizeof entries / sizeof entries[0]; k++) {
      unsigned e = entries[k];
      unsigned hi = e & 1u;
      snprintf(name, sizeof name, "FIRST_%u_%u", layers[l], e);
      field(name, DPF_TF_CW_WINDOW(layers[l], e / 2u), hi ? DPF_TF_CFG_FIRST_HI_SHIFT : DPF_TF_CFG_FIRST_LO_SHIFT,
            hi ? DPF_TF_CFG_FIRST_HI_MASK : DPF_TF_CFG_FIRST_LO_MASK);
      snprintf(name, sizeof name, "LAST_%u_%u", layers[l], e);
      field(name, DPF_TF_CW_WINDOW(layers[l], e / 2u), hi ? DPF_TF_CFG_LAST_HI_SHIFT : DPF_TF_CFG_LAST_LO_SHIFT,
            hi ? DPF_TF_CFG_LAST_HI_MASK : DPF_TF_CFG_LAST_LO_MASK);
    }
  }
  for (l = 0; l < sizeof patterns / sizeof patterns[0]; l++) {
    for (k = 0; k < sizeof weights / sizeof weights[0]; k++) {
      unsigned w = weights[k];
      unsigned hi = w & 1u;
      snprintf(name, sizeof name, "WEIGHT_%u_%u", patterns[l], w);
      field(name, DPF_TF_CW_WEIGHT(patterns[l], w / 2u), hi ? DPF_TF_CFG_WEIGHT_HI_SHIFT : DPF_TF_CFG_WEIGHT_LO_SHIFT,
            hi ? DPF_TF_CFG_WEIGHT_HI_MASK : DPF_TF_CFG_WEIGHT_LO_MASK);
    }
  }
  return 0;
}
