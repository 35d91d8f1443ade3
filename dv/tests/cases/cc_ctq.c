/* cc_ctq.c: control-core firmware of the context-queue test (ctq_test.h, ctq_cmp.c).
 * Starts compute harts CTQ_FIRST_HART..CTQ_LAST_HART (1..4 in server-main, 1 and 2 in
 * bringup-min, where it first maps segment 8, the compute code's memory) at CTQ_ENTRY_PC and
 * waits until each has marked CTQ_MARK_READY.
 * The transfers are the driver's (sw/idscp_drv.c): idscp_ctq_broadcast reads STATUS before
 * CONFIG (a transfer must not be running), writes CONFIG, pushes the first CTQ_ENTRIES words at
 * once and then rounds of one STATUS read and at most the free entries; STATUS.overflow must
 * read 0 before each CONFIG of phases A and C, in the STATUS read after the last push (the
 * driver's result) and after the transfer is done.
 * Phase A: a 32-word broadcast context (word 0 the resume PC) to every hart (the words are
 *   prepared and the overflow bit read before the call, so that the measurement of the
 *   testbench, from the CONFIG write to the last hart's fetch of the resume PC, covers the
 *   transfer only); waits for STATUS.done and for every hart's CTQ_MARK_A_DONE. Built with
 *   CTQ_BROADCAST_ONLY (the placement runs of top_ctq) the firmware ends there.
 * Phase B: a second 32-word broadcast of which only CTQ_B_WORDS are pushed (half the context,
 *   at most the queue's entries): CONFIG (idscp_ctq_configure) and idscp_ctq_push_n; when
 *   hart 1 marks CTQ_MARK_B_HALF the firmware aborts, checks STATUS (aborted, not busy, level
 *   0), writes the abort flag for the other harts and waits for every hart's CTQ_MARK_B_DONE.
 * Phase C: for each hart in turn a run-controller restart at CTQ_LOAD_PC, then a one-hart
 *   broadcast of the hart's own context; waits for the hart's CTQ_MARK_C_DONE.
 * Returns 0 when every step of the firmware held (the harts report their own checks). */
#include "idscp_sw.h"
#include "idscp_drv.h"
#include "ctq_test.h"

#define MAX_POLLS 200000u
/* The driver's queue depth (programs.mk defines it per configuration) is the test's. */
_Static_assert(IDSCP_CTQ_ENTRIES == CTQ_ENTRIES, "IDSCP_CTQ_ENTRIES of this configuration");
#define CTQ_STATUS_ABORTED_MASK 0x400u
#define CTQ_STATUS_TO_PUSH_SHIFT 16
#define SEG8_VALUE (0x008u | IDSCP_SEG_CACHEABLE | IDSCP_SEG_CMP_ENABLE)
/* Return codes of main beyond 1..13: STATUS.overflow set before CONFIG or after the transfer,
 * a busy STATUS before phase B's CONFIG, and the driver's push result r (1..7, IDSCP_CTQ_PUSH_*
 * flags) of each phase added to FAIL_*_PUSH. */
#define FAIL_A_OVERFLOW_BEFORE 14
#define FAIL_A_OVERFLOW_AFTER 15
#define FAIL_C_OVERFLOW_BEFORE 16
#define FAIL_C_OVERFLOW_AFTER 17
#define FAIL_B_BUSY_BEFORE 18
#define FAIL_A_PUSH 20 /* 21 .. 27 */
#define FAIL_B_PUSH 28 /* 29 .. 35 */
#define FAIL_C_PUSH 36 /* 37 .. 43 */

static unsigned ctx[CTQ_CTX_WORDS];

static void build_context(unsigned seed, unsigned hart_part) {
  unsigned i;
  ctx[0] = CTQ_RESUME_PC;
  for (i = 1; i < CTQ_CTX_WORDS; i++) ctx[i] = ctq_ctx_value(seed, hart_part, i);
}

static int wait_mark(unsigned h, unsigned mark) {
  unsigned n;
  for (n = 0; n < MAX_POLLS; n++) {
    if (IDSCP_MARK(h) == mark) return 1;
  }
  return 0;
}

static int wait_all(unsigned mark) {
  unsigned h;
  for (h = CTQ_FIRST_HART; h <= CTQ_LAST_HART; h++) {
    if (!wait_mark(h, mark)) return 0;
  }
  return 1;
}

/* STATUS.overflow is sticky: clear after the transfer means no push of it was refused. */
static int overflow_clear(void) {
  return (idscp_ctq_status() & IDSCP_CTQ_STATUS_OVERFLOW_MASK) == 0u;
}

int main(void) {
  unsigned h;
  unsigned st;
  int r;
#ifdef CTQ_BRINGUP_MIN
  IDSCP_SEG(8) = SEG8_VALUE;
  if (IDSCP_SEG(8) != SEG8_VALUE) return 13;
#endif
  IDSCP_MBOX_AUX(0) = 0;
  for (h = CTQ_FIRST_HART; h <= CTQ_LAST_HART; h++) {
    IDSCP_MBOX_DONE(h) = 0;
    IDSCP_MBOX_RESULT(h) = 0;
    IDSCP_MBOX_EXIT(h) = 0;
    IDSCP_MARK(h) = 0;
    idscp_rc_set_restart_pc(h, CTQ_ENTRY_PC);
  }
  idscp_rc_set_run(CTQ_HARTS);
  if (!wait_all(CTQ_MARK_READY)) return 1;

  /* Phase A: broadcast. */
  build_context(CTQ_SEED_A, 0);
  if (!overflow_clear()) return FAIL_A_OVERFLOW_BEFORE;
  r = (int)idscp_ctq_broadcast(CTQ_HARTS, ctx, CTQ_CTX_WORDS);
  if (r) return FAIL_A_PUSH + r;
  if (!idscp_ctq_wait_done(MAX_POLLS)) return 2;
  if (!overflow_clear()) return FAIL_A_OVERFLOW_AFTER;
  if (!wait_all(CTQ_MARK_A_DONE)) return 3;
#ifdef CTQ_BROADCAST_ONLY
  return 0;
#endif

  /* Phase B: abort after hart 1 took the pushed part of the context. */
  build_context(CTQ_SEED_B, 0);
  if (idscp_ctq_status() & IDSCP_CTQ_STATUS_BUSY_MASK) return FAIL_B_BUSY_BEFORE;
  idscp_ctq_configure(CTQ_HARTS, CTQ_CTX_WORDS, 1);
  r = (int)idscp_ctq_push_n(ctx, CTQ_B_WORDS);
  if (r) return FAIL_B_PUSH + r;
  if (!wait_mark(CTQ_FIRST_HART, CTQ_MARK_B_HALF)) return 4;
  idscp_ctq_abort();
  st = idscp_ctq_status();
  if ((st & CTQ_STATUS_ABORTED_MASK) == 0u) return 5;
  if (st & (IDSCP_CTQ_STATUS_BUSY_MASK | IDSCP_CTQ_STATUS_DONE_MASK)) return 6;
  if ((st & IDSCP_CTQ_STATUS_LEVEL_MASK) != 0u) return 7;
  if ((st >> CTQ_STATUS_TO_PUSH_SHIFT) != 0u) return 8;
  IDSCP_MBOX_AUX(0) = CTQ_ABORT_FLAG;
  if (!wait_all(CTQ_MARK_B_DONE)) return 9;

  /* Phase C: restart each hart from its own context. */
  for (h = CTQ_FIRST_HART; h <= CTQ_LAST_HART; h++) {
    if (!idscp_rc_restart_harts(1u << h, CTQ_LOAD_PC, MAX_POLLS)) return 10;
    build_context(CTQ_SEED_C, h);
    if (!overflow_clear()) return FAIL_C_OVERFLOW_BEFORE;
    r = (int)idscp_ctq_broadcast(1u << h, ctx, CTQ_CTX_WORDS);
    if (r) return FAIL_C_PUSH + r;
    if (!idscp_ctq_wait_done(MAX_POLLS)) return 11;
    if (!overflow_clear()) return FAIL_C_OVERFLOW_AFTER;
    if (!wait_mark(h, CTQ_MARK_C_DONE)) return 12;
  }
  return 0;
}
