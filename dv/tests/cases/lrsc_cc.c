/* lrsc_cc.c: control-core firmware of the LR/SC test (compute program lrsc_cmp.c). Maps
 * segment 8 (0x8000_0000) cacheable and segment 9 device, both open to the compute harts, clears
 * the mailbox words of each started hart (result, done, exit, request, step), starts the harts
 * at 0x8000_0000, then serves their requests until every hart's done word is set, and checks
 * each hart's result word. A request word LRSC_REQ(h) holds a granule address of hart h and a
 * code: a word store of the inverted address to the granule, a byte store of LRSC_CC_BYTE into
 * byte 2 of the granule, or the hart's software interrupt (MSIP). The control core performs it
 * and clears the request word; the compute hart waits for that before its SC. The word and byte
 * stores reach the granule before the request word is cleared (the TCM stores of the control
 * core are performed in program order); the FENCE also orders the MSIP store (register bus).
 * Build parameter: CMP_HARTS (RUN mask, bit h = hart h). Same numbers as lrsc_cmp.c. */
#include "idscp_sw.h"
#include "idscp_drv.h"

#ifndef CMP_HARTS
#error "CMP_HARTS (mask of the started compute harts) is not defined"
#endif

#define CMP_ENTRY 0x80000000u
#define SEG8_VALUE (0x008u | IDSCP_SEG_CACHEABLE | IDSCP_SEG_CMP_ENABLE)
#define SEG9_VALUE (0x009u | IDSCP_SEG_DEVICE | IDSCP_SEG_CMP_ENABLE)

#define LRSC_STEP(h) IDSCP_REG32(IDSCP_MBOX_BASE + 0xE0u + 4u * (h))
#define LRSC_REQ(h) IDSCP_REG32(IDSCP_MBOX_BASE + 0x40u + 4u * (h))
#define LRSC_REQ_CODE_MASK 3u
#define LRSC_REQ_WORD 1u
#define LRSC_REQ_BYTE 2u
#define LRSC_REQ_MSIP 3u
#define LRSC_CC_BYTE 0xCCu

/* Performs request r of hart h; returns 0 for an unknown code. */
static unsigned serve(unsigned h, unsigned r) {
  unsigned a = r & ~LRSC_REQ_CODE_MASK;
  switch (r & LRSC_REQ_CODE_MASK) {
    case LRSC_REQ_WORD:
      IDSCP_REG32(a) = ~a;
      break;
    case LRSC_REQ_BYTE:
      *(volatile unsigned char *)(a + 2u) = LRSC_CC_BYTE;
      break;
    case LRSC_REQ_MSIP:
      idscp_timer_set_msip(h, 1);
      break;
    default:
      return 0;
  }
  idscp_fence();
  return 1;
}

int main(void) {
  unsigned h;
  unsigned pending = CMP_HARTS;
  unsigned bad = 0;
  IDSCP_SEG(8) = SEG8_VALUE;
  IDSCP_SEG(9) = SEG9_VALUE;
  if (IDSCP_SEG(8) != SEG8_VALUE) return 2;
  if (IDSCP_SEG(9) != SEG9_VALUE) return 3;
  LRSC_STEP(0) = 0;
  for (h = 1; h < 8; h++) {
    if ((CMP_HARTS >> h) & 1u) {
      IDSCP_MBOX_DONE(h) = 0;
      IDSCP_MBOX_RESULT(h) = 0;
      IDSCP_MBOX_EXIT(h) = 0;
      LRSC_REQ(h) = 0;
      LRSC_STEP(h) = 0;
      IDSCP_RC_RESTART_PC_REG(h) = CMP_ENTRY;
    }
  }
  IDSCP_RC_RUN_REG = CMP_HARTS;
  while (pending) {
    for (h = 1; h < 8; h++) {
      unsigned r;
      if (!((pending >> h) & 1u)) continue;
      r = LRSC_REQ(h);
      if (r != 0u) {
        if (!serve(h, r)) bad = 1;
        LRSC_REQ(h) = 0;
      }
      if (IDSCP_MBOX_DONE(h) == IDSCP_DONE_MAGIC) pending &= ~(1u << h);
    }
  }
  if (bad) return 5;
  for (h = 1; h < 8; h++) {
    if (((CMP_HARTS >> h) & 1u) && IDSCP_MBOX_RESULT(h) != IDSCP_CRC32_CHECK) return 4;
  }
  return 0;
}
