/* cc_ctq_deadlock.c: control-core firmware of the broadcast-deadlock test (fp_test.h,
 * ctq_deadlock_cmp.c). In bringup-min (FP_BRINGUP_MIN) it first maps segment 8, the compute code.
 * Starts harts 1..N, configures a broadcast of FP_DL_WORDS words to every hart and pushes them
 * one at a time, each when STATUS.level is below FP_ENTRIES (the driver rule: a push into a full
 * queue is refused). Waits for the transfer's done and every hart's done word, then checks that
 * STATUS shows done, level 0, nothing left to push and no overflow. Returns 0 when every check
 * held. */
#include "idscp_sw.h"
#include "idscp_drv.h"
#include "fp_test.h"

int main(void) {
  unsigned h;
  unsigned i;
  unsigned n;
  unsigned st;
#ifdef FP_BRINGUP_MIN
  IDSCP_SEG(8) = FP_SEG8_VALUE;
  if (IDSCP_SEG(8) != FP_SEG8_VALUE) return 20;
#endif
  for (h = FP_FIRST_HART; h <= FP_LAST_HART; h++) {
    IDSCP_MBOX_DONE(h) = 0;
    IDSCP_MBOX_RESULT(h) = 0;
    IDSCP_MBOX_EXIT(h) = 0;
    IDSCP_MBOX_AUX(h) = 0;
    IDSCP_MARK(h) = 0;
    idscp_rc_set_restart_pc(h, FP_CMP_ENTRY);
  }
  idscp_ctq_configure(FP_HARTS, FP_DL_WORDS, 1);
  idscp_rc_set_run(FP_HARTS);
  for (i = 0; i < FP_DL_WORDS; i++) {
    for (n = 0; (idscp_ctq_status() & FP_ST_LEVEL_MASK) >= FP_ENTRIES; n++) {
      if (n >= FP_MAX_POLLS) return 1;
    }
    idscp_ctq_push(fp_word(FP_SEED_DEADLOCK, i));
  }
  if (!idscp_ctq_wait_done(FP_MAX_POLLS)) return 2;
  for (h = FP_FIRST_HART; h <= FP_LAST_HART; h++) {
    for (n = 0; IDSCP_MBOX_DONE(h) != IDSCP_DONE_MAGIC; n++) {
      if (n >= FP_MAX_POLLS) return 3;
    }
  }
  st = idscp_ctq_status();
  if ((st & (FP_ST_DONE_MASK | FP_ST_BUSY_MASK | FP_ST_ABORTED_MASK)) != FP_ST_DONE_MASK) return 4;
  if ((st & FP_ST_LEVEL_MASK) != 0u || (st >> FP_ST_TO_PUSH_SHIFT) != 0u) return 5;
  if (st & FP_ST_OVERFLOW_MASK) return 6;
  return 0;
}
