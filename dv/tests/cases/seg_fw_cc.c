/* seg_fw_cc.c: control-core firmware of the segment and firewall change test (top_seg_fw;
 * seg_fw_test.h, seg_fw_cmp.c). Maps segment 8 (code, cacheable) and 9 (device), opens segments
 * 10 and 11 to the compute harts, starts the harts at 0x8000_0000 and runs the SF_STEPS steps
 * while they run: epoch 2k, FENCE, the writes of SEG[10], SEG[11], TCMCFG_PRIV_BASE and
 * TCMCFG_PRIV_SIZE, their read back (each must read the written value), epoch 2k + 1, a wait.
 * Then the SF_RACES quick changes (seg_fw_test.h) with the epoch even, the epoch word
 * SF_E_DONE, the wait for every hart's done word and the check of their RESULT words. Nothing
 * else orders these writes with the harts' accesses. Build parameter: CMP_HARTS. */
#include "idscp_sw.h"
#include "idscp_drv.h"
#include "seg_fw_test.h"

#ifndef CMP_HARTS
#error "CMP_HARTS (mask of the started compute harts) is not defined"
#endif

#define CMP_ENTRY 0x80000000u
#define MAX_POLLS 400000u
#define SEG8_VALUE (0x008u | IDSCP_SEG_CACHEABLE | IDSCP_SEG_CMP_ENABLE)
#define SEG9_VALUE (0x009u | IDSCP_SEG_DEVICE | IDSCP_SEG_CMP_ENABLE)
#define TCMCFG(off) IDSCP_REG(IDSCP_TCMCFG_BASE, off)

static unsigned seg10_value(unsigned kind) {
  switch (kind) {
    case 0: return 0x00Au | IDSCP_SEG_CACHEABLE | IDSCP_SEG_CMP_ENABLE;
    case 1: return 0x00Au | IDSCP_SEG_DEVICE | IDSCP_SEG_CMP_ENABLE;
    case 2: return 0x00Au | IDSCP_SEG_CMP_ENABLE;
    default: return 0x00Au | IDSCP_SEG_CACHEABLE;
  }
}

static void wait_turns(unsigned n) {
  while (n != 0u) {
    __asm__ volatile("" : "+r"(n));
    n--;
  }
}

int main(void) {
  IDSCP_SEG(8) = SEG8_VALUE;
  IDSCP_SEG(9) = SEG9_VALUE;
  IDSCP_SEG(10) = seg10_value(0);
  IDSCP_SEG(11) = 0x00Bu | IDSCP_SEG_DEVICE | IDSCP_SEG_CMP_ENABLE;
  if (IDSCP_SEG(8) != SEG8_VALUE || IDSCP_SEG(9) != SEG9_VALUE) return 2;
  IDSCP_MBOX_AUX(SF_AUX_EPOCH) = 0;
  for (unsigned h = 1; h < 8u; h++) {
    if ((CMP_HARTS >> h) & 1u) {
      IDSCP_MBOX_DONE(h) = 0;
      IDSCP_MBOX_RESULT(h) = 0;
      IDSCP_MBOX_EXIT(h) = 0;
      IDSCP_RC_RESTART_PC_REG(h) = CMP_ENTRY;
    }
  }
  IDSCP_RC_RUN_REG = CMP_HARTS;
  for (unsigned k = 0; k < SF_STEPS; k++) {
    unsigned s10 = seg10_value(SF_SEG10_KIND(k));
    unsigned s11 = 0x00Bu | IDSCP_SEG_DEVICE | (SF_SEG11_EN(k) ? IDSCP_SEG_CMP_ENABLE : 0u);
    unsigned base = SF_COVER(k) ? SF_COVER_BASE : SF_WIN_BASE;
    unsigned size = SF_COVER(k) ? SF_COVER_SIZE : SF_WIN_SIZE;
    IDSCP_MBOX_AUX(SF_AUX_EPOCH) = 2u * k;
    idscp_fence();
    IDSCP_SEG(10) = s10;
    IDSCP_SEG(11) = s11;
    TCMCFG(IDSCP_TCMCFG_PRIV_BASE) = base;
    TCMCFG(IDSCP_TCMCFG_PRIV_SIZE) = size;
    if (IDSCP_SEG(10) != s10 || IDSCP_SEG(11) != s11) return 10 + k;
    if (TCMCFG(IDSCP_TCMCFG_PRIV_BASE) != base || TCMCFG(IDSCP_TCMCFG_PRIV_SIZE) != size)
      return 20 + k;
    IDSCP_MBOX_AUX(SF_AUX_EPOCH) = 2u * k + 1u;
    wait_turns(SF_WAIT(k));
  }
  IDSCP_MBOX_AUX(SF_AUX_EPOCH) = 2u * SF_STEPS;
  for (unsigned r = 0; r < SF_RACES; r++) {
    unsigned cover = (r / 2u) % 2u;
    IDSCP_SEG(10) = seg10_value(r % 4u);
    IDSCP_SEG(11) = 0x00Bu | IDSCP_SEG_DEVICE | ((r % 2u) ? IDSCP_SEG_CMP_ENABLE : 0u);
    TCMCFG(IDSCP_TCMCFG_PRIV_BASE) = cover ? SF_COVER_BASE : SF_WIN_BASE;
    TCMCFG(IDSCP_TCMCFG_PRIV_SIZE) = cover ? SF_COVER_SIZE : SF_WIN_SIZE;
    wait_turns(SF_RACE_WAIT(r));
  }
  IDSCP_MBOX_AUX(SF_AUX_EPOCH) = SF_E_DONE;
  for (unsigned h = 1; h < 8u; h++) {
    if (!((CMP_HARTS >> h) & 1u)) continue;
    for (unsigned n = 0; IDSCP_MBOX_DONE(h) != IDSCP_DONE_MAGIC; n++) {
      if (n >= MAX_POLLS) return 4;
    }
    if (IDSCP_MBOX_RESULT(h) != IDSCP_CRC32_CHECK) return 5;
  }
  return 0;
}
