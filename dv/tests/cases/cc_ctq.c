/* cc_ctq.c: control-core firmware of the context-queue test (ctq_test.h, ctq_cmp.c).
 * Starts compute harts CTQ_FIRST_HART..CTQ_LAST_HART (1..4 in server-main, 1 and 2 in
 * bringup-min, where it first maps segment 8, the compute code's memory) at CTQ_ENTRY_PC and
 * waits until each has marked CTQ_MARK_READY.
 * Phase A: a 32-word broadcast context (word 0 the resume PC) to every hart: CONFIG, then the
 *   32 pushes back to back as straight-line stores (the words are prepared before CONFIG, so
 *   that the measurement of the testbench, from the CONFIG write to the last hart's fetch of
 *   the resume PC, covers the transfer only); waits for STATUS.done and for every hart's
 *   CTQ_MARK_A_DONE.
 * Phase B: a second broadcast of which only CTQ_B_WORDS are pushed (half the context, at most
 *   the queue's entries: the queue holds them all, so no push waits); when hart 1 marks
 *   CTQ_MARK_B_HALF the firmware aborts, checks STATUS (aborted, not busy, level 0), writes
 *   the abort flag for the other harts and waits for every hart's CTQ_MARK_B_DONE.
 * Phase C: for each hart in turn a run-controller restart at CTQ_LOAD_PC, then a one-hart
 *   broadcast of the hart's own context; waits for the hart's CTQ_MARK_C_DONE.
 * Returns 0 when every step of the firmware held (the harts report their own checks). */
#include "idscp_sw.h"
#include "idscp_drv.h"
#include "ctq_test.h"

#define MAX_POLLS 200000u
#define CTQ_STATUS_ABORTED_MASK 0x400u
#define CTQ_STATUS_TO_PUSH_SHIFT 16
#define SEG8_VALUE (0x008u | IDSCP_SEG_CACHEABLE | IDSCP_SEG_CMP_ENABLE)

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

/* The CTQ_CTX_WORDS pushes of ctx as straight-line code: groups of loads from the data TCM,
 * each followed by as many stores to PUSH, no branch between the stores, so that posted
 * register-bus stores issue one per cycle. The first group is two words, so that the first
 * push (which starts the hand-over) leaves soon after CONFIG; then 6, 8, 8 and 8 words. */
static inline __attribute__((always_inline)) void push_ctx_straight(void) {
  volatile unsigned *push = &IDSCP_REG(IDSCP_CTQ_BASE, IDSCP_CTQ_PUSH);
  _Static_assert(CTQ_CTX_WORDS == 32u, "push_ctx_straight pushes 32 words");
  __asm__ volatile(
      "lw t0, 0(%1)\n"
      "lw t1, 4(%1)\n"
      "sw t0, 0(%0)\n"
      "sw t1, 0(%0)\n"
      "lw t0, 8(%1)\n"
      "lw t1, 12(%1)\n"
      "lw t2, 16(%1)\n"
      "lw s1, 20(%1)\n"
      "lw a2, 24(%1)\n"
      "lw a3, 28(%1)\n"
      "sw t0, 0(%0)\n"
      "sw t1, 0(%0)\n"
      "sw t2, 0(%0)\n"
      "sw s1, 0(%0)\n"
      "sw a2, 0(%0)\n"
      "sw a3, 0(%0)\n"
      "lw t0, 32(%1)\n"
      "lw t1, 36(%1)\n"
      "lw t2, 40(%1)\n"
      "lw s1, 44(%1)\n"
      "lw a2, 48(%1)\n"
      "lw a3, 52(%1)\n"
      "lw a4, 56(%1)\n"
      "lw a5, 60(%1)\n"
      "sw t0, 0(%0)\n"
      "sw t1, 0(%0)\n"
      "sw t2, 0(%0)\n"
      "sw s1, 0(%0)\n"
      "sw a2, 0(%0)\n"
      "sw a3, 0(%0)\n"
      "sw a4, 0(%0)\n"
      "sw a5, 0(%0)\n"
      "lw t0, 64(%1)\n"
      "lw t1, 68(%1)\n"
      "lw t2, 72(%1)\n"
      "lw s1, 76(%1)\n"
      "lw a2, 80(%1)\n"
      "lw a3, 84(%1)\n"
      "lw a4, 88(%1)\n"
      "lw a5, 92(%1)\n"
      "sw t0, 0(%0)\n"
      "sw t1, 0(%0)\n"
      "sw t2, 0(%0)\n"
      "sw s1, 0(%0)\n"
      "sw a2, 0(%0)\n"
      "sw a3, 0(%0)\n"
      "sw a4, 0(%0)\n"
      "sw a5, 0(%0)\n"
      "lw t0, 96(%1)\n"
      "lw t1, 100(%1)\n"
      "lw t2, 104(%1)\n"
      "lw s1, 108(%1)\n"
      "lw a2, 112(%1)\n"
      "lw a3, 116(%1)\n"
      "lw a4, 120(%1)\n"
      "lw a5, 124(%1)\n"
      "sw t0, 0(%0)\n"
      "sw t1, 0(%0)\n"
      "sw t2, 0(%0)\n"
      "sw s1, 0(%0)\n"
      "sw a2, 0(%0)\n"
      "sw a3, 0(%0)\n"
      "sw a4, 0(%0)\n"
      "sw a5, 0(%0)\n"
      :
      : "r"(push), "r"(ctx)
      : "t0", "t1", "t2", "s1", "a2", "a3", "a4", "a5", "memory");
}

int main(void) {
  unsigned h;
  unsigned st;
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
  idscp_ctq_configure(CTQ_HARTS, CTQ_CTX_WORDS, 1);
  push_ctx_straight();
  if (!idscp_ctq_wait_done(MAX_POLLS)) return 2;
  if (!wait_all(CTQ_MARK_A_DONE)) return 3;

  /* Phase B: abort after hart 1 took the pushed part of the context. */
  build_context(CTQ_SEED_B, 0);
  idscp_ctq_configure(CTQ_HARTS, CTQ_CTX_WORDS, 1);
  idscp_ctq_push_n(ctx, CTQ_B_WORDS);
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
    idscp_ctq_configure(1u << h, CTQ_CTX_WORDS, 1);
    push_ctx_straight();
    if (!idscp_ctq_wait_done(MAX_POLLS)) return 11;
    if (!wait_mark(h, CTQ_MARK_C_DONE)) return 12;
  }
  return 0;
}
