/* wb_excl_st.c: a store to the line of a reservation between LR.W and SC.W, in a write-back
 * exclusive-capable segment (segment 12; constants of wb_test.h), compute hart 1. The hart
 * stores the counter word and a second word of one line and waits for them with a FENCE, then
 * LR.W of the counter (the line invalidation is a flush: the stores are in memory before the
 * exclusive read), a store to the second word (a miss of the reserved line, which the D-cache
 * does not allocate during the sequence: the store goes to memory as a partial line write) and
 * SC.W of the counter. Mark 1 when the SC succeeds, 3 when it fails. Then the counter is stored
 * again with the SC's value, so that the image after the firmware's flush-all is the model's
 * whatever the SC left in memory. Compared with the model only (the SC's outcome is the
 * subordinate's). */
#include "wb_test.h"

#define XS_LINE (WB_EXCL_BASE + 0x200u)
#define XS_CNT (XS_LINE + 0x00u)
#define XS_W1 (XS_LINE + 0x08u)

static unsigned lr(unsigned a) {
  unsigned v;
  __asm__ volatile("lr.w %0, (%1)" : "=r"(v) : "r"(a) : "memory");
  return v;
}
static unsigned sc(unsigned a, unsigned v) {
  unsigned r;
  __asm__ volatile("sc.w %0, %2, (%1)" : "=r"(r) : "r"(a), "r"(v) : "memory");
  return r;
}

int main(void) {
  volatile unsigned *cnt = (volatile unsigned *)XS_CNT;
  volatile unsigned *w1 = (volatile unsigned *)XS_W1;
  unsigned v;
  unsigned r;
  *cnt = 0x5C000100u;
  *w1 = 0x5C000200u;
  __asm__ volatile("fence" ::: "memory");
  v = lr(XS_CNT);
  *w1 = 0x5C000201u;
  r = sc(XS_CNT, v + 1u);
  IDSCP_MARK(1) = (r == 0u) ? 1u : 3u;
  *cnt = v + 1u;
  IDSCP_MBOX_RESULT(1) = WB_RESULT(1);
  IDSCP_MBOX_DONE(1) = IDSCP_DONE_MAGIC;
  return 0;
}
