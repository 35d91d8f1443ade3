/* wb_excl_ord.c: LR.W right behind a store of the same hart to its word, in a write-back
 * exclusive-capable segment (segment 12; constants of wb_test.h), compute hart 1. The word's
 * line is not cached: the store misses (write-allocate). The LR's line invalidation is a flush
 * that completes when the eviction buffer no longer holds the line, so the exclusive read sees
 * the store in memory (D-cache chapter, Write-back segments, Interplay). Mark 1 after the LR.
 * Compared with the model only. */
#include "wb_test.h"

#define XO_CNT (WB_EXCL_BASE + 0x300u)

static unsigned lr(unsigned a) {
  unsigned v;
  __asm__ volatile("lr.w %0, (%1)" : "=r"(v) : "r"(a) : "memory");
  return v;
}

int main(void) {
  volatile unsigned *cnt = (volatile unsigned *)XO_CNT;
  unsigned v;
  *cnt = 0x5C000300u;
  v = lr(XO_CNT);
  IDSCP_MARK(1) = 1u;
  IDSCP_MBOX_AUX(1) = v;
  IDSCP_MBOX_RESULT(1) = WB_RESULT(1);
  IDSCP_MBOX_DONE(1) = IDSCP_DONE_MAGIC;
  return 0;
}
