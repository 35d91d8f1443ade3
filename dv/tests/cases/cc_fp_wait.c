/* cc_fp_wait.c: control-core firmware of the per-hart fast-page test (fp_test.h,
 * fp_wait_cmp.c). In bringup-min (FP_BRINGUP_MIN) it first maps segment 8, the compute code.
 * Configures a broadcast of FP_WAIT_WORDS words to every compute hart, pushes all but the last
 * word (the queue is then full) and starts the harts. When harts 2..N have marked FP_MARK_READY
 * (hart 1's pop waits by then), the watchdog monitors them with a stage-1 limit of
 * FP_WAIT_STAGE1 clk_aon cycles; the firmware kicks whenever every monitored heartbeat flag is
 * set. A hart that a waiting pop of hart 1 held behind it would miss its heartbeat and expire.
 * When every loop is done the firmware stops monitoring, checks that no time-out was recorded
 * (watchdog STATUS 0) and that it kicked, writes FP_STOP, pushes the last word and waits for
 * the transfer's done and every hart's done word. Returns 0 when every check held. */
#include "idscp_sw.h"
#include "idscp_drv.h"
#include "fp_test.h"

#define MIN_KICKS 8u

static int wait_marks(unsigned mark) {
  unsigned h;
  unsigned n;
  for (h = 2; h <= FP_LAST_HART; h++) {
    for (n = 0; IDSCP_MARK(h) != mark; n++) {
      if (n >= FP_MAX_POLLS) return 0;
    }
  }
  return 1;
}

static int all_marked(unsigned mark) {
  unsigned h;
  for (h = 2; h <= FP_LAST_HART; h++) {
    if (IDSCP_MARK(h) != mark) return 0;
  }
  return 1;
}

int main(void) {
  unsigned monitor = FP_HARTS & ~(1u << FP_FIRST_HART);
  unsigned kicks = 0;
  unsigned h;
  unsigned i;
  unsigned n;
#ifdef FP_BRINGUP_MIN
  IDSCP_SEG(8) = FP_SEG8_VALUE;
  if (IDSCP_SEG(8) != FP_SEG8_VALUE) return 20;
#endif
  IDSCP_MBOX_AUX(0) = 0;
  for (h = FP_FIRST_HART; h <= FP_LAST_HART; h++) {
    IDSCP_MBOX_DONE(h) = 0;
    IDSCP_MBOX_RESULT(h) = 0;
    IDSCP_MBOX_EXIT(h) = 0;
    IDSCP_MBOX_AUX(h) = 0;
    IDSCP_MARK(h) = 0;
    idscp_rc_set_restart_pc(h, FP_CMP_ENTRY);
  }
  idscp_ctq_configure(FP_HARTS, FP_WAIT_WORDS, 1);
  for (i = 0; i < FP_ENTRIES; i++) idscp_ctq_push(fp_word(FP_SEED_WAIT, i));
  if ((idscp_ctq_status() & FP_ST_LEVEL_MASK) != FP_ENTRIES) return 1;
  idscp_rc_set_run(FP_HARTS);
  if (!wait_marks(FP_MARK_READY)) return 2;

  idscp_wdt_configure(FP_WAIT_STAGE1, FP_WAIT_STAGE2, monitor, 0);
  for (n = 0; !all_marked(FP_MARK_LOOPED); n++) {
    if (n >= FP_MAX_POLLS) return 3;
    if ((idscp_wdt_flags() & monitor) == monitor) {
      idscp_wdt_kick();
      kicks++;
    }
    if (idscp_wdt_status() != 0u) return 4;
  }
  IDSCP_REG32(IDSCP_WDT_BASE + IDSCP_WDT_MONITOR) = 0;
  idscp_wdt_kick();
  if (idscp_wdt_status() != 0u) return 5;
  if (kicks < MIN_KICKS) return 6;

  IDSCP_MBOX_AUX(0) = FP_STOP;
  for (n = 0; (idscp_ctq_status() & FP_ST_LEVEL_MASK) >= FP_ENTRIES; n++) {
    if (n >= FP_MAX_POLLS) return 7;
  }
  idscp_ctq_push(fp_word(FP_SEED_WAIT, FP_ENTRIES));
  if (!idscp_ctq_wait_done(FP_MAX_POLLS)) return 8;
  for (h = FP_FIRST_HART; h <= FP_LAST_HART; h++) {
    for (n = 0; IDSCP_MBOX_DONE(h) != IDSCP_DONE_MAGIC; n++) {
      if (n >= FP_MAX_POLLS) return 9;
    }
  }
  if (idscp_ctq_status() & FP_ST_OVERFLOW_MASK) return 10;
  return 0;
}
