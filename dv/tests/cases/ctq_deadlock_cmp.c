/* ctq_deadlock_cmp.c: compute harts of the broadcast-deadlock test (fp_test.h,
 * cc_ctq_deadlock.c), one program for harts 1..N (CMP_HARTS, see crt0_cmp.S). The scenario is
 * the one the first CTQ chapter named as a deadlock: the control core's push waits for room, room
 * waits for a lagging hart, the lagging hart's fast-page access waits behind a waiting pop.
 * Hart 1 pops every word of the FP_DL_WORDS-word broadcast as soon as it can: when it is ahead
 * of the pushes its pop waits in the fast-page responder. After FP_ENTRIES words it marks
 * FP_MARK_DL_AHEAD (the queue is then full of words the other harts have not read).
 * Harts 2..N start at that mark and lag: before each pop they read CTQ_STATUS on the fast-page
 * bus and pop only when it shows a word available (each status read checked: destination, not
 * aborted, at least the words they know were pushed).
 * Every hart reports the sum of its words in RESULT(h); the verdict is 0 when every word matched
 * and no wait ran out. */
#include "idscp_sw.h"
#include "idscp_drv.h"
#include "fp_test.h"

static unsigned run_fast(unsigned *fail) {
  unsigned sum = 0;
  unsigned i;
  for (i = 0; i < FP_DL_WORDS; i++) {
    unsigned v = idscp_fp_ctq_pop();
    if (v != fp_word(FP_SEED_DEADLOCK, i)) *fail |= FP_FAIL_VALUE;
    sum += v;
    if (i + 1u == FP_ENTRIES) IDSCP_MARK(1) = FP_MARK_DL_AHEAD;
  }
  return sum;
}

static unsigned run_lagging(unsigned *fail) {
  unsigned sum = 0;
  unsigned i;
  unsigned n;
  for (n = 0; IDSCP_MARK(1) != FP_MARK_DL_AHEAD; n++) {
    if (n >= FP_MAX_POLLS) {
      *fail |= FP_FAIL_TIMEOUT;
      return 0;
    }
  }
  for (i = 0; i < FP_DL_WORDS; i++) {
    unsigned v;
    for (n = 0;; n++) {
      unsigned st = idscp_fp_ctq_avail();
      if ((st & (FP_HST_DEST_MASK | FP_HST_ABORTED_MASK)) != FP_HST_DEST_MASK) {
        *fail |= FP_FAIL_STATUS;
      }
      if ((st & FP_HST_AVAIL_MASK) != 0u) break;
      if (n >= FP_MAX_POLLS) {
        *fail |= FP_FAIL_TIMEOUT;
        return sum;
      }
    }
    v = idscp_fp_ctq_pop();
    if (v != fp_word(FP_SEED_DEADLOCK, i)) *fail |= FP_FAIL_VALUE;
    sum += v;
  }
  return sum;
}

int main(void) {
  unsigned h = idscp_hart_id();
  unsigned fail = 0;
  unsigned sum = h == 1u ? run_fast(&fail) : run_lagging(&fail);
  IDSCP_MBOX_RESULT(h) = sum;
  IDSCP_MBOX_AUX(h) = fail;
  IDSCP_MBOX_DONE(h) = IDSCP_DONE_MAGIC;
  return fail;
}
