/* cc_ctq.c: control-core firmware of the context-queue test (ctq_test.h, ctq_cmp.c).
 * Starts compute harts CTQ_FIRST_HART..CTQ_LAST_HART (1..4 in server-main, 1 and 2 in
 * bringup-min, where it first maps segment 8, the compute code's memory) at CTQ_ENTRY_PC and
 * waits until each has marked CTQ_MARK_READY.
 * Every transfer is started and pushed by config_and_push: CONFIG, a STATUS read, at most the
 * free entries pushed back to back, another STATUS read, and so on (a push to a full queue
 * would be refused and its word lost); STATUS.overflow must read 0 before each CONFIG of phases
 * A and C, in the STATUS read after the last push and after the transfer is done.
 * Phase A: a 32-word broadcast context (word 0 the resume PC) to every hart (the words are
 *   prepared and the overflow bit read before CONFIG, so that the measurement of the testbench,
 *   from the CONFIG write to the last hart's fetch of the resume PC, covers the transfer only);
 *   waits for STATUS.done and for every hart's CTQ_MARK_A_DONE.
 * Phase B: a second broadcast of which only CTQ_B_WORDS are pushed (half the context, at most
 *   the queue's entries: the first STATUS read after CONFIG leaves room for all of them); when
 *   hart 1 marks CTQ_MARK_B_HALF the firmware aborts, checks STATUS (aborted, not busy, level
 *   0), writes the abort flag for the other harts and waits for every hart's CTQ_MARK_B_DONE.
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
/* Results of config_and_push (0: every word pushed), added to the phase's FAIL_*_PUSH code. */
#define PUSH_FAIL_NOT_BUSY 1
#define PUSH_FAIL_OVERFLOW 2
/* Return codes of main beyond 1..13: STATUS.overflow set before CONFIG or after the transfer,
 * and the failed push of each phase (FAIL_*_PUSH + PUSH_FAIL_*). */
#define FAIL_A_OVERFLOW_BEFORE 14
#define FAIL_A_PUSH 14 /* 15, 16 */
#define FAIL_A_OVERFLOW_AFTER 17
#define FAIL_B_PUSH 17 /* 18, 19 */
#define FAIL_C_OVERFLOW_BEFORE 20
#define FAIL_C_PUSH 20 /* 21, 22 */
#define FAIL_C_OVERFLOW_AFTER 23

/* The control core's costs that shape the push loop (read from the retire trace of top_ctq,
 * +ctq_trace): a taken branch or jump costs about 6 cycles, and so does a backward branch that
 * is not taken; a forward branch that is not taken costs 1; a load that follows a store to the
 * register port waits about 3 cycles; stores issue one per cycle. The loop therefore pushes in
 * groups of PUSH_GROUP words, loaded into registers and then stored back to back, reached by one
 * jump per round, and takes forward branches only on the rare paths. */
#define PUSH_GROUP 4
#define PUSH_BLOCK_WORDS 16

/* The context, and one group more: the last group of a round loads the next round's first
 * words, past the end after the last round. */
static unsigned ctx[CTQ_CTX_WORDS + PUSH_GROUP];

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

/* One round (label n, its stub label s): reads STATUS and, while the transfer runs
 * (STATUS.busy), pushes room = min(CTQ_ENTRIES - level, left) rounded down to whole groups by a
 * jump into PUSH_BLOCK; with no whole group free it reads STATUS again through the stub (a
 * forward branch, so that the common path, a round with room, pays 1 cycle for it). In:
 * %[base] the CTQ block, %[ptr] the next word, %[left] the words still to push (a multiple of
 * PUSH_GROUP), %[end] the address after PUSH_BLOCK. The round advances ptr and left; 9: is
 * reached with t0 = a STATUS value that was not busy. The level of the read counts every
 * earlier push (one register port, in order) and pops only lower it until the next push, so no
 * push of the round finds the queue full. */
#define PUSH_ROUND(n, s)                                                                     \
  #n ":\n"                                                                                  \
  "  lw t0, %[status](%[base])\n"                                                           \
  "  andi t1, t0, %[busy]\n"                                                                \
  "  beqz t1, 9f\n"                                                                         \
  "  andi t0, t0, %[level]\n"                                                               \
  "  li t1, %[entries]\n"                                                                   \
  "  sub t0, t1, t0\n"                                                                      \
  "  andi t0, t0, -%[group]\n"                                                              \
  "  beqz t0, " #s "f\n"                                                                    \
  "  bltu %[left], t0, 8f\n"                                                                \
  "7:\n"                                                                                    \
  "  sub %[left], %[left], t0\n"                                                            \
  "  slli t1, t0, 2\n"                                                                      \
  "  add %[ptr], %[ptr], t1\n"                                                              \
  "  slli t0, t0, 3\n"                                                                      \
  "  sub t0, %[end], t0\n"                                                                  \
  "  addi t1, %[ptr], -4 * %[block]\n"                                                      \
  "  jr t0\n"
/* Group g of PUSH_BLOCK (8 bytes a word, no compressed encodings): pushes back to back the four
 * words held in t2, s0, s1, a2, then loads the next four, at t1 + 16 (g + 1) + 0 .. 12. A round of
 * room words jumps to group (PUSH_BLOCK_WORDS - room) / PUSH_GROUP with t1 = the word after the
 * round - 4 PUSH_BLOCK_WORDS and the round's first four words in the registers; its last group
 * loads the first four words of the next round, so that every round's first push follows its
 * jump at once (the loads after a store wait, the stores do not). */
#define PUSH_GROUP_CODE(g)                                                                   \
  "  sw t2, %[push](%[base])\n"                                                             \
  "  sw s0, %[push](%[base])\n"                                                             \
  "  sw s1, %[push](%[base])\n"                                                             \
  "  sw a2, %[push](%[base])\n"                                                             \
  "  lw t2, 16 * " #g " + 16(t1)\n"                                                         \
  "  lw s0, 16 * " #g " + 20(t1)\n"                                                         \
  "  lw s1, 16 * " #g " + 24(t1)\n"                                                         \
  "  lw a2, 16 * " #g " + 28(t1)\n"
#define PUSH_BLOCK PUSH_GROUP_CODE(0) PUSH_GROUP_CODE(1) PUSH_GROUP_CODE(2) PUSH_GROUP_CODE(3)

/* Writes CONFIG (cfg) and pushes ctx[0..n-1] as the context-queue chapter says firmware pushes:
 * reads STATUS, pushes at most the free entries (CTQ_ENTRIES - level) back to back without
 * reading again, then reads STATUS again, until every word is pushed (PUSH_ROUND; the round
 * after the block is a second copy of the round's code, not a branch back). n is a multiple of
 * PUSH_GROUP. Returns 0 when every word was pushed while STATUS read busy and the STATUS read
 * after the last push shows no overflow (sticky: no push of the transfer was refused), else
 * PUSH_FAIL_*. */
static int __attribute__((noinline)) config_and_push(unsigned cfg, unsigned n) {
  unsigned base = IDSCP_CTQ_BASE;
  const unsigned *ptr = ctx;
  unsigned left = n;
  unsigned end;
  unsigned st;
  _Static_assert(CTQ_ENTRIES <= PUSH_BLOCK_WORDS, "a round pushes at most PUSH_BLOCK_WORDS");
  _Static_assert(PUSH_BLOCK_WORDS == 4 * PUSH_GROUP, "PUSH_BLOCK holds four groups");
  _Static_assert(CTQ_ENTRIES % PUSH_GROUP == 0u, "whole groups fill the queue");
  _Static_assert(CTQ_CTX_WORDS % PUSH_GROUP == 0u, "transfers are whole groups");
  _Static_assert(CTQ_B_WORDS % PUSH_GROUP == 0u, "transfers are whole groups");
  __asm__ volatile(
      "  .option push\n"
      "  .option norvc\n"
      "  lla %[end], 6f\n"
      "  lw t2, 0(%[ptr])\n"
      "  lw s0, 4(%[ptr])\n"
      "  lw s1, 8(%[ptr])\n"
      "  lw a2, 12(%[ptr])\n"
      "  sw %[cfg], %[config](%[base])\n" PUSH_ROUND(1, 3) PUSH_BLOCK
      "6:\n"
      "  beqz %[left], 5f\n" PUSH_ROUND(2, 4)
      "8:\n"
      "  mv t0, %[left]\n"
      "  j 7b\n"
      "3:\n"
      "  j 1b\n"
      "4:\n"
      "  j 2b\n"
      "5:\n"
      "  lw t0, %[status](%[base])\n"
      "9:\n"
      "  mv %[st], t0\n"
      "  .option pop\n"
      : [ptr] "+r"(ptr), [left] "+r"(left), [end] "=&r"(end), [st] "=r"(st)
      : [base] "r"(base), [cfg] "r"(cfg), [config] "i"(IDSCP_CTQ_CONFIG),
        [push] "i"(IDSCP_CTQ_PUSH), [status] "i"(IDSCP_CTQ_STATUS),
        [busy] "i"(IDSCP_CTQ_STATUS_BUSY_MASK), [level] "i"(IDSCP_CTQ_STATUS_LEVEL_MASK),
        [entries] "i"(CTQ_ENTRIES), [block] "i"(PUSH_BLOCK_WORDS), [group] "i"(PUSH_GROUP)
      : "t0", "t1", "t2", "s0", "s1", "a2", "memory");
  if (left != 0u) return PUSH_FAIL_NOT_BUSY;
  if (st & IDSCP_CTQ_STATUS_OVERFLOW_MASK) return PUSH_FAIL_OVERFLOW;
  return 0;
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
  r = config_and_push(idscp_ctq_config_value(CTQ_HARTS, CTQ_CTX_WORDS, 1), CTQ_CTX_WORDS);
  if (r) return FAIL_A_PUSH + r;
  if (!idscp_ctq_wait_done(MAX_POLLS)) return 2;
  if (!overflow_clear()) return FAIL_A_OVERFLOW_AFTER;
  if (!wait_all(CTQ_MARK_A_DONE)) return 3;

  /* Phase B: abort after hart 1 took the pushed part of the context. */
  build_context(CTQ_SEED_B, 0);
  r = config_and_push(idscp_ctq_config_value(CTQ_HARTS, CTQ_CTX_WORDS, 1), CTQ_B_WORDS);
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
    r = config_and_push(idscp_ctq_config_value(1u << h, CTQ_CTX_WORDS, 1), CTQ_CTX_WORDS);
    if (r) return FAIL_C_PUSH + r;
    if (!idscp_ctq_wait_done(MAX_POLLS)) return 11;
    if (!overflow_clear()) return FAIL_C_OVERFLOW_AFTER;
    if (!wait_mark(h, CTQ_MARK_C_DONE)) return 12;
  }
  return 0;
}
