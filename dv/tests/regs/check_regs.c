/* Prints the values of sw/dpf_regs.h in the format of dump_pkg.sv */
#include <stdio.h>

#include "dpf_regs.h"

static void value(const char *name, unsigned v) { printf("%s 0x%08x\n", name, v); }

static void field(const char *name, unsigned word, unsigned shift, unsigned mask) {
  printf("F_%s 0x%08x 0x%08x 0x%08x\n", name, word, shift, mask);
}

int main(void) {
  char name[64];
  unsigned r;
  unsigned l;
  unsigned k;
  static const unsigned res_entries[] = {0u, 1u, 2u, 62u, 63u};
  static const unsigned weight_entries[] = {0u, 1u, 2u, 254u, 255u};

  value("REG_ID", DPF_REG_ID);
  value("REG_BUILD0", DPF_REG_BUILD0);
  value("REG_BUILD1", DPF_REG_BUILD1);
  value("REG_CTRL", DPF_REG_CTRL);
  value("REG_STATUS", DPF_REG_STATUS);
  value("REG_EXPECTED_CRC", DPF_REG_EXPECTED_CRC);
  value("REG_LAST_CRC", DPF_REG_LAST_CRC);
  value("REG_IRQ_STATUS", DPF_REG_IRQ_STATUS);
  value("REG_IRQ_MASK", DPF_REG_IRQ_MASK);
  value("REG_CNT_EVENTS", DPF_REG_CNT_EVENTS);
  value("REG_CNT_DROPS", DPF_REG_CNT_DROPS);
  value("REG_CNT_OUTSIDE", DPF_REG_CNT_OUTSIDE);
  value("REG_CNT_REGZ_TRUNC", DPF_REG_CNT_REGZ_TRUNC);
  value("REG_CNT_REGION_TRUNC", DPF_REG_CNT_REGION_TRUNC);
  value("REG_CNT_SECTOR_TRUNC", DPF_REG_CNT_SECTOR_TRUNC);
  value("REG_CNT_PILEUP", DPF_REG_CNT_PILEUP);
  value("REG_CNT_TIMING", DPF_REG_CNT_TIMING);
  value("REG_CNT_APPLIED", DPF_REG_CNT_APPLIED);
  value("REG_CNT_REJECTED", DPF_REG_CNT_REJECTED);
  value("N_LINKS", DPF_N_LINKS);
  for (l = 0; l < DPF_N_LINKS; l++) {
    snprintf(name, sizeof name, "REG_CNT_LINK_%u", l);
    value(name, DPF_REG_CNT_LINK(l));
  }
  value("REG_CNT_BOUNDARY", DPF_REG_CNT_BOUNDARY);
  value("SHADOW_BASE", DPF_SHADOW_BASE);
  value("LIVE_BASE", DPF_LIVE_BASE);
  value("SHADOW_LAST", DPF_SHADOW(DPF_CFG_WORDS - 1u));
  value("LIVE_LAST", DPF_LIVE(DPF_CFG_WORDS - 1u));
  value("CFG_WORDS", DPF_CFG_WORDS);
  value("BLOCK_ID", DPF_ID_VALUE);

  value("CTRL_COMMIT", DPF_CTRL_COMMIT);
  value("CTRL_CLEAR", DPF_CTRL_CLEAR_COUNTERS);
  value("ST_LOCKED", DPF_STATUS_LOCKED);
  value("ST_ID_LEARNED", DPF_STATUS_ID_LEARNED);
  value("ST_PENDING", DPF_STATUS_PENDING);
  value("ST_PHASE_SHIFT", DPF_STATUS_PHASE_SHIFT);
  value("ST_PHASE_MASK", DPF_STATUS_PHASE_MASK);
  value("ST_ACTIVE_BANK", DPF_STATUS_ACTIVE_BANK);
  value("ST_REJECTED", DPF_STATUS_REJECTED);
  value("ST_CORE_RESET", DPF_STATUS_CORE_RESET);
  value("ST_EPOCH_SHIFT", DPF_STATUS_EPOCH_SHIFT);
  value("ST_EPOCH_MASK", DPF_STATUS_EPOCH_MASK);
  value("PHASE_IDLE", DPF_PHASE_IDLE);
  value("PHASE_DRAIN", DPF_PHASE_DRAIN);
  value("PHASE_COPY", DPF_PHASE_COPY);
  value("PHASE_ORBIT", DPF_PHASE_ORBIT_WAIT);
  value("IRQ_APPLIED", DPF_IRQ_APPLIED);
  value("IRQ_REJECTED", DPF_IRQ_REJECTED);
  value("IRQ_LINK", DPF_IRQ_LINK);
  value("IRQ_TIMING", DPF_IRQ_TIMING);

  value("CW_HALO", DPF_CW_HALO);
  value("CW_CONE_MU", DPF_CW_CONE_MU);
  value("CW_CONE_EM", DPF_CW_CONE_EM);
  value("CW_CONE_HAD", DPF_CW_CONE_HAD);
  value("CW_VTX_PT", DPF_CW_VTX_PT);
  value("CW_VTX_SEL", DPF_CW_VTX_SEL);
  value("CW_DZ_CUT", DPF_CW_DZ_CUT);
  value("CW_PU_CONE", DPF_CW_PU_CONE);
  value("CW_ALPHA_FLOOR", DPF_CW_ALPHA_FLOOR);
  value("CW_MIN_WPT", DPF_CW_MIN_WPT);
  value("CW_REGION_BASE", DPF_CW_REGION_BASE);
  value("CW_RES_HAD_BASE", DPF_CW_RES_HAD_BASE);
  value("CW_RES_EM_BASE", DPF_CW_RES_EM_BASE);
  value("CW_WEIGHT_BASE", DPF_CW_WEIGHT_BASE);
  value("MAX_REGIONS", DPF_MAX_REGIONS);
  value("RES_ENTRIES", DPF_RES_ENTRIES);
  value("WEIGHT_ENTRIES", DPF_WEIGHT_ENTRIES);

  field("HALO_ETA", DPF_CW_HALO, DPF_CFG_HALO_ETA_SHIFT, DPF_CFG_HALO_ETA_MASK);
  field("HALO_PHI", DPF_CW_HALO, DPF_CFG_HALO_PHI_SHIFT, DPF_CFG_HALO_PHI_MASK);
  field("CONE_MU", DPF_CW_CONE_MU, DPF_CFG_CONE_MU_SHIFT, DPF_CFG_CONE_MU_MASK);
  field("CONE_EM", DPF_CW_CONE_EM, DPF_CFG_CONE_EM_SHIFT, DPF_CFG_CONE_EM_MASK);
  field("CONE_HAD", DPF_CW_CONE_HAD, DPF_CFG_CONE_HAD_SHIFT, DPF_CFG_CONE_HAD_MASK);
  field("VTX_PT_MIN", DPF_CW_VTX_PT, DPF_CFG_VTX_PT_MIN_SHIFT, DPF_CFG_VTX_PT_MIN_MASK);
  field("VTX_PT_MAX", DPF_CW_VTX_PT, DPF_CFG_VTX_PT_MAX_SHIFT, DPF_CFG_VTX_PT_MAX_MASK);
  field("VTX_QUAL_MIN", DPF_CW_VTX_SEL, DPF_CFG_VTX_QUAL_MIN_SHIFT, DPF_CFG_VTX_QUAL_MIN_MASK);
  field("VTX_WINDOW", DPF_CW_VTX_SEL, DPF_CFG_VTX_WINDOW_SHIFT, DPF_CFG_VTX_WINDOW_MASK);
  field("DZ_CUT", DPF_CW_DZ_CUT, DPF_CFG_DZ_CUT_SHIFT, DPF_CFG_DZ_CUT_MASK);
  field("CONE_PU", DPF_CW_PU_CONE, DPF_CFG_CONE_PU_SHIFT, DPF_CFG_CONE_PU_MASK);
  field("DR2_MIN", DPF_CW_PU_CONE, DPF_CFG_DR2_MIN_SHIFT, DPF_CFG_DR2_MIN_MASK);
  field("ALPHA_FLOOR", DPF_CW_ALPHA_FLOOR, DPF_CFG_ALPHA_FLOOR_SHIFT, DPF_CFG_ALPHA_FLOOR_MASK);
  field("MIN_WPT", DPF_CW_MIN_WPT, DPF_CFG_MIN_WPT_SHIFT, DPF_CFG_MIN_WPT_MASK);

  for (r = 0; r < DPF_MAX_REGIONS; r++) {
    snprintf(name, sizeof name, "ETA_LO_%u", r);
    field(name, DPF_CW_REGION_ETA(r), DPF_CFG_ETA_LO_SHIFT, DPF_CFG_ETA_LO_MASK);
    snprintf(name, sizeof name, "ETA_HI_%u", r);
    field(name, DPF_CW_REGION_ETA(r), DPF_CFG_ETA_HI_SHIFT, DPF_CFG_ETA_HI_MASK);
    snprintf(name, sizeof name, "PHI_LO_%u", r);
    field(name, DPF_CW_REGION_PHI(r), DPF_CFG_PHI_LO_SHIFT, DPF_CFG_PHI_LO_MASK);
    snprintf(name, sizeof name, "PHI_HI_%u", r);
    field(name, DPF_CW_REGION_PHI(r), DPF_CFG_PHI_HI_SHIFT, DPF_CFG_PHI_HI_MASK);
    snprintf(name, sizeof name, "MEDIAN_%u", r);
    field(name, DPF_CW_REGION_PU(r), DPF_CFG_MEDIAN_SHIFT, DPF_CFG_MEDIAN_MASK);
    snprintf(name, sizeof name, "INV_RMS_%u", r);
    field(name, DPF_CW_REGION_PU(r), DPF_CFG_INV_RMS_SHIFT, DPF_CFG_INV_RMS_MASK);
  }

  for (k = 0; k < sizeof res_entries / sizeof res_entries[0]; k++) {
    unsigned e = res_entries[k];
    unsigned hi = e & 1u;
    snprintf(name, sizeof name, "RES_HAD_%u", e);
    field(name, DPF_CW_RES_HAD(e / 2u), hi ? DPF_CFG_RES_HI_SHIFT : DPF_CFG_RES_LO_SHIFT,
          hi ? DPF_CFG_RES_HI_MASK : DPF_CFG_RES_LO_MASK);
    snprintf(name, sizeof name, "RES_EM_%u", e);
    field(name, DPF_CW_RES_EM(e / 2u), hi ? DPF_CFG_RES_HI_SHIFT : DPF_CFG_RES_LO_SHIFT,
          hi ? DPF_CFG_RES_HI_MASK : DPF_CFG_RES_LO_MASK);
  }
  for (k = 0; k < sizeof weight_entries / sizeof weight_entries[0]; k++) {
    unsigned e = weight_entries[k];
    unsigned hi = e & 1u;
    snprintf(name, sizeof name, "WEIGHT_%u", e);
    field(name, DPF_CW_WEIGHT(e / 2u), hi ? DPF_CFG_WEIGHT_HI_SHIFT : DPF_CFG_WEIGHT_LO_SHIFT,
          hi ? DPF_CFG_WEIGHT_HI_MASK : DPF_CFG_WEIGHT_LO_MASK);
  }
  return 0;
}
