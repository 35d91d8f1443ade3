/* lrsc_race_cc.c: control-core firmware of the LR/SC race test (top_lrsc_race;
 * lrsc_race_test.h, lrsc_race_cmp.c). Maps segment 8 cacheable and segment 9 device, both open to
 * the compute harts, clears the mailbox words of the started harts, starts them at 0x8000_0000
 * and, until every hart's done word is set, writes the harts' granules and neighbouring words in
 * turn with waits of varying length between the writes: a word store to the granule, a byte
 * store into byte 1 of the granule, a word store to the neighbouring word. Nothing orders these
 * writes with the harts' LR and SC. Then it sets the stop word and checks every hart's RESULT.
 * Build parameter: CMP_HARTS. */
#include "idscp_sw.h"
#include "idscp_drv.h"
#include "lrsc_race_test.h"

#ifndef CMP_HARTS
#error "CMP_HARTS (mask of the started compute harts) is not defined"
#endif

#define CMP_ENTRY 0x80000000u
#define SEG8_VALUE (0x008u | IDSCP_SEG_CACHEABLE | IDSCP_SEG_CMP_ENABLE)
#define SEG9_VALUE (0x009u | IDSCP_SEG_DEVICE | IDSCP_SEG_CMP_ENABLE)

static void wait_turns(unsigned n) {
  while (n != 0u) {
    __asm__ volatile("" : "+r"(n));
    n--;
  }
}

static unsigned all_done(void) {
  for (unsigned h = 1; h < 8u; h++) {
    if (((CMP_HARTS >> h) & 1u) && IDSCP_MBOX_DONE(h) != IDSCP_DONE_MAGIC) return 0u;
  }
  return 1u;
}

int main(void) {
  unsigned k = 0;
  IDSCP_SEG(8) = SEG8_VALUE;
  IDSCP_SEG(9) = SEG9_VALUE;
  if (IDSCP_SEG(8) != SEG8_VALUE) return 2;
  if (IDSCP_SEG(9) != SEG9_VALUE) return 3;
  IDSCP_MBOX_AUX(RACE_STOP_AUX) = 0;
  for (unsigned h = 1; h < 8u; h++) {
    if ((CMP_HARTS >> h) & 1u) {
      IDSCP_MBOX_DONE(h) = 0;
      IDSCP_MBOX_RESULT(h) = 0;
      IDSCP_MBOX_EXIT(h) = 0;
      IDSCP_RC_RESTART_PC_REG(h) = CMP_ENTRY;
    }
  }
  IDSCP_RC_RUN_REG = CMP_HARTS;
  while (!all_done()) {
    for (unsigned h = 1; h < 8u; h++) {
      if (!((CMP_HARTS >> h) & 1u)) continue;
      switch (k % 3u) {
        case 0:
          IDSCP_REG32(RACE_GRAN(h)) = 0xCC000000u | (k & 0xFFFFu);
          break;
        case 1:
          *(volatile unsigned char *)(RACE_GRAN(h) + 1u) = (unsigned char)k;
          break;
        default:
          IDSCP_REG32(RACE_NEIGHBOUR(h)) = 0xCD000000u | (k & 0xFFFFu);
          break;
      }
      wait_turns(10u + (k * 13u) % 37u);
      k++;
    }
  }
  IDSCP_MBOX_AUX(RACE_STOP_AUX) = RACE_STOP_MAGIC;
  for (unsigned h = 1; h < 8u; h++) {
    if (((CMP_HARTS >> h) & 1u) && IDSCP_MBOX_RESULT(h) != IDSCP_CRC32_CHECK) return 4;
  }
  return 0;
}
