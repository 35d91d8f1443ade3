/* fp_wait_cmp.c: compute harts of the per-hart fast-page test (fp_test.h, cc_fp_wait.c), one
 * program for harts 1..N (CMP_HARTS, see crt0_cmp.S).
 * Hart 1 pops the FP_ENTRIES words pushed before the start, marks FP_MARK_WAIT and pops once
 * more: its view is empty, so the pop waits in the fast-page responder until the firmware pushes
 * the last word, after the other harts' loops (thousands of cycles).
 * Harts 2..N wait for hart 1's mark, then run FP_WAIT_ITER iterations of a fast-page CTQ_STATUS
 * read (checked: destination, not aborted, words available = FP_ENTRIES - words popped so far)
 * and a fast-page heartbeat write, with a pop every FP_WAIT_POP_EVERY iterations; then they keep
 * writing heartbeats until the firmware's FP_STOP, and pop the last word.
 * Every hart reports the sum of its words in RESULT(h); the verdict is 0 when every popped word
 * and every status read matched and no wait ran out. */
#include "idscp_sw.h"
#include "idscp_drv.h"
#include "fp_test.h"

static unsigned pop_checked(unsigned i, unsigned *fail) {
  unsigned v = idscp_fp_ctq_pop();
  if (v != fp_word(FP_SEED_WAIT, i)) *fail |= FP_FAIL_VALUE;
  return v;
}

static unsigned run_waiter(unsigned *fail) {
  unsigned sum = 0;
  unsigned i;
  for (i = 0; i < FP_ENTRIES; i++) sum += pop_checked(i, fail);
  IDSCP_MARK(1) = FP_MARK_WAIT;
  sum += pop_checked(FP_ENTRIES, fail);
  return sum;
}

static unsigned run_other(unsigned h, unsigned *fail) {
  unsigned sum = 0;
  unsigned popped = 0;
  unsigned n;
  unsigned it;
  for (n = 0; IDSCP_MARK(1) != FP_MARK_WAIT; n++) {
    if (n >= FP_MAX_POLLS) {
      *fail |= FP_FAIL_TIMEOUT;
      return 0;
    }
  }
  IDSCP_MARK(h) = FP_MARK_READY;
  for (it = 0; it < FP_WAIT_ITER; it++) {
    unsigned st = idscp_fp_ctq_avail();
    unsigned want = FP_HST_DEST_MASK | (FP_ENTRIES - popped);
    if (st != want) *fail |= FP_FAIL_STATUS;
    idscp_fp_heartbeat();
    if (it % FP_WAIT_POP_EVERY == 0u && popped < FP_ENTRIES) {
      sum += pop_checked(popped, fail);
      popped++;
    }
  }
  IDSCP_MARK(h) = FP_MARK_LOOPED;
  for (n = 0; IDSCP_MBOX_AUX(0) != FP_STOP; n++) {
    if (n >= FP_MAX_POLLS) {
      *fail |= FP_FAIL_TIMEOUT;
      break;
    }
    idscp_fp_heartbeat();
  }
  for (; popped < FP_WAIT_WORDS; popped++) sum += pop_checked(popped, fail);
  return sum;
}

int main(void) {
  unsigned h = idscp_hart_id();
  unsigned fail = 0;
  unsigned sum = h == 1u ? run_waiter(&fail) : run_other(h, &fail);
  IDSCP_MBOX_RESULT(h) = sum;
  IDSCP_MBOX_AUX(h) = fail;
  IDSCP_MBOX_DONE(h) = IDSCP_DONE_MAGIC;
  return fail;
}
