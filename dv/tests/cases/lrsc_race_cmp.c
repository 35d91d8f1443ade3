/* lrsc_race_cmp.c: LR.W / SC.W while other cores write without program order (test
 * top_lrsc_race; lrsc_race_test.h). Every started hart h runs RACE_ITERS iterations on its own
 * granule RACE_GRAN(h): LR.W, a wait of RACE_WAIT(h, i) loop turns, SC.W of a value of its own,
 * and stores the SC result in RACE_RES(h, i). After the SC of some iterations it stores a word to
 * the next started hart's granule or to that hart's neighbouring word, at a time unrelated to that
 * hart's LR and SC. The control core (lrsc_race_cc.c) and the testbench (through the AXI
 * subordinate) write the granules and neighbouring words at other unrelated times. Whether an SC
 * succeeds depends on where those writes land; the testbench observes every grant of the DTCM
 * and checks each SC result against the TCM chapter's reservation rule. The hart checks nothing
 * about the outcomes itself: it reports completion (the CRC32 check value in its RESULT word). */
#include "idscp_sw.h"
#include "idscp_drv.h"
#include "lrsc_race_test.h"

#ifndef CMP_HARTS
#error "CMP_HARTS (mask of the started compute harts) is not defined"
#endif

static unsigned next_hart(unsigned h) {
  for (unsigned k = h + 1u; k < 8u; k++)
    if ((CMP_HARTS >> k) & 1u) return k;
  for (unsigned k = 1; k < h; k++)
    if ((CMP_HARTS >> k) & 1u) return k;
  return h;
}

/* LR.W, n turns of a two-instruction loop, SC.W; returns the SC result (0 success, 1 failure). */
static inline unsigned lr_wait_sc(unsigned a, unsigned d, unsigned n) {
  unsigned r;
  unsigned t;
  __asm__ volatile(
      "lr.w %1, (%2)\n"
      "beqz %3, 2f\n"
      "1: addi %3, %3, -1\n"
      "bnez %3, 1b\n"
      "2: sc.w %0, %4, (%2)\n"
      : "=&r"(r), "=&r"(t), "+r"(a), "+r"(n)
      : "r"(d)
      : "memory");
  (void)t;
  return r;
}

int main(void) {
  unsigned h = idscp_hart_id();
  unsigned p = next_hart(h);
  for (unsigned i = 0; i < RACE_ITERS; i++) {
    unsigned data = 0xA5000000u | (h << 16) | i;
    unsigned r = lr_wait_sc(RACE_GRAN(h), data, RACE_WAIT(h, i));
    IDSCP_REG32(RACE_RES(h, i)) = r;
    if (p != h && (i % 3u) == RACE_OTHER_GRAN)
      IDSCP_REG32(RACE_GRAN(p)) = 0xE0000000u | (h << 16) | i;
    if (p != h && (i % 3u) == RACE_OTHER_NEIGHBOUR)
      IDSCP_REG32(RACE_NEIGHBOUR(p)) = 0xE1000000u | (h << 16) | i;
  }
  IDSCP_MBOX_RESULT(h) = IDSCP_CRC32_CHECK;
  IDSCP_MBOX_DONE(h) = IDSCP_DONE_MAGIC;
  return 0;
}
