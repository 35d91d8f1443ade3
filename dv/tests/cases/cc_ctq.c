/* cc_ctq.c: control-core firmware of the context-queue test (ctq_test.h, ctq_cmp.c).
 * Starts compute harts CTQ_FIRST_HART..CTQ_LAST_HART (1..4 in server-main, 1 and 2 in
 * bringup-min, where it first maps segment 8, the compute code's memory) at CTQ_ENTRY_PC and
 * waits until each has marked CTQ_MARK_READY.
 * Every transfer is started and pushed by config_and_push: a STATUS read before CONFIG (the
 * previous transfer must not be running: then the accepted CONFIG empties the queue), CONFIG,
 * CTQ_ENTRIES words pushed at once, then rounds of a FENCE, one STATUS read and at most the free
 * entries pushed back to back (a push to a full queue would be refused and its word lost);
 * STATUS.overflow must read 0 before each CONFIG of phases A and C, in the STATUS read after the
 * last push and after the transfer is done.
 * Phase A: a 32-word broadcast context (word 0 the resume PC) to every hart (the words are
 *   prepared and the overflow bit read before CONFIG, so that the measurement of the testbench,
 *   from the CONFIG write to the last hart's fetch of the resume PC, covers the transfer only);
 *   waits for STATUS.done and for every hart's CTQ_MARK_A_DONE.
 * Phase B: a second broadcast of which only CTQ_B_WORDS are pushed (half the context, at most
 *   the queue's entries: all of them are the first push block after CONFIG); when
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
/* Results of config_and_push (0: every word pushed), added to the phase's FAIL_*_PUSH code. */
#define PUSH_FAIL_NOT_BUSY 1
#define PUSH_FAIL_OVERFLOW 2
#define PUSH_FAIL_SIZE 3        /* n below CTQ_ENTRIES or not whole groups */
#define PUSH_FAIL_BUSY_BEFORE 4 /* STATUS before CONFIG: a transfer still running */
/* Return codes of main beyond 1..13: STATUS.overflow set before CONFIG or after the transfer,
 * and the failed push of each phase (FAIL_*_PUSH + PUSH_FAIL_*). */
#define FAIL_A_OVERFLOW_BEFORE 14
#define FAIL_A_PUSH 14 /* 15 .. 18 */
#define FAIL_A_OVERFLOW_AFTER 19
#define FAIL_B_PUSH 19 /* 20 .. 23 */
#define FAIL_C_OVERFLOW_BEFORE 24
#define FAIL_C_PUSH 24 /* 25 .. 28 */
#define FAIL_C_OVERFLOW_AFTER 29

/* The control core's costs that shape the push loop (read from the retire trace of top_ctq,
 * +ctq_trace): a taken branch or jump costs about 6 cycles, and so does a backward branch that
 * is not taken; a forward branch that is not taken costs 1; a load that follows a store to the
 * register port waits about 3 cycles; stores issue one per cycle; MUL takes 35 cycles (not
 * used). A STATUS read stops the core until it is answered (about 6 cycles), so the cost of a
 * round is the time from that read to the next push. */

/* A push block holds CTQ_ENTRIES words, the most a round can push, in groups of PUSH_GROUP words
 * (no compressed encodings). A group pushes back to back the words held in its registers
 * (ptr[0..PUSH_GROUP-1]: t2, s0, s1, a2), advances ptr, left and fin by the group and loads the
 * next group's words; the loads after the stores wait, the stores do not. A round pushes whole
 * groups, so the group is the queue's quarter in server-main (four words, 12 instructions: 12
 * bytes a word) and half of it in bring-up (two words, 8 instructions: 16 bytes a word), where
 * rounds of four words would wait for an empty queue; the nop makes every group entry 8-byte
 * aligned (the fetch block), as the block start is. MUL_WORD_BYTES(r) multiplies r by the bytes
 * a word (ra and t1 free, r not t1); the core's MUL takes 35 cycles. */
#if CTQ_ENTRIES == 16
#define PUSH_GROUP 4
#define PUSH_WORD_BYTES 12
#define PUSH_GROUP_CODE                                                                      \
  "  sw t2, %[push](%[base])\n"                                                             \
  "  sw s0, %[push](%[base])\n"                                                             \
  "  sw s1, %[push](%[base])\n"                                                             \
  "  sw a2, %[push](%[base])\n"                                                             \
  "  addi %[ptr], %[ptr], 16\n"                                                             \
  "  addi %[left], %[left], -4\n"                                                           \
  "  addi %[fin], %[fin], %[gbytes]\n"                                                      \
  "  nop\n"                                                                                 \
  "  lw t2, 0(%[ptr])\n"                                                                    \
  "  lw s0, 4(%[ptr])\n"                                                                    \
  "  lw s1, 8(%[ptr])\n"                                                                    \
  "  lw a2, 12(%[ptr])\n"
#define PUSH_FIRST_LOADS                                                                     \
  "  lw t2, 0(%[ptr])\n"                                                                    \
  "  lw s0, 4(%[ptr])\n"                                                                    \
  "  lw s1, 8(%[ptr])\n"                                                                    \
  "  lw a2, 12(%[ptr])\n"
#define PUSH_BLOCK PUSH_GROUP_CODE PUSH_GROUP_CODE PUSH_GROUP_CODE PUSH_GROUP_CODE
#define MUL_WORD_BYTES(r)                                                                    \
  "  slli t1, " r ", 3\n"                                                                   \
  "  slli ra, " r ", 2\n"                                                                   \
  "  add " r ", t1, ra\n"
#elif CTQ_ENTRIES == 4
#define PUSH_GROUP 2
#define PUSH_WORD_BYTES 16
#define PUSH_GROUP_CODE                                                                      \
  "  sw t2, %[push](%[base])\n"                                                             \
  "  sw s0, %[push](%[base])\n"                                                             \
  "  addi %[ptr], %[ptr], 8\n"                                                              \
  "  addi %[left], %[left], -2\n"                                                           \
  "  addi %[fin], %[fin], %[gbytes]\n"                                                      \
  "  nop\n"                                                                                 \
  "  lw t2, 0(%[ptr])\n"                                                                    \
  "  lw s0, 4(%[ptr])\n"
#define PUSH_FIRST_LOADS                                                                     \
  "  lw t2, 0(%[ptr])\n"                                                                    \
  "  lw s0, 4(%[ptr])\n"
#define PUSH_BLOCK PUSH_GROUP_CODE PUSH_GROUP_CODE
#define MUL_WORD_BYTES(r) "  slli " r ", " r ", 4\n"
#else
#error "push block for this queue depth not written"
#endif
#define PUSH_GROUP_BYTES (PUSH_GROUP * PUSH_WORD_BYTES)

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

/* Writes CONFIG (cfg) and pushes ctx[0..n-1] as the context-queue chapter allows:
 * - STATUS is read before CONFIG: the transfer must not be running (a CONFIG while ACTIVE would
 *   be refused). An accepted CONFIG empties the queue, so the first CTQ_ENTRIES words are pushed
 *   right after it without a STATUS read (the push block, entered from the top).
 * - Every later round reads STATUS once. When the transfer runs and every word left fits
 *   (level <= CTQ_ENTRIES - left), it jumps to fin, the entry of the block that pushes left
 *   words to its end (kept by the groups, so this last round costs three instructions, two
 *   branches and the jump after the read). Else the free entries (CTQ_ENTRIES - level, whole
 *   groups) are pushed by a jump to the group that leaves that many words to the block's end;
 *   with no whole group free STATUS is read again at once.
 * The level of a read counts every earlier push (one register port, in order) and pops only
 * lower it until the next push, so no push finds the queue full. n is a multiple of PUSH_GROUP
 * and at least CTQ_ENTRIES. Returns 0 when every word was pushed while STATUS read busy and the
 * STATUS read after the last push shows no overflow (sticky: no push of the transfer was
 * refused), else PUSH_FAIL_*. */
static int __attribute__((noinline)) config_and_push(unsigned cfg, unsigned n) {
  unsigned base = IDSCP_CTQ_BASE;
  const unsigned *ptr = ctx;
  unsigned left = n;
  unsigned fin;
  unsigned st;
  _Static_assert(CTQ_ENTRIES % PUSH_GROUP == 0u, "whole groups fill the queue");
  _Static_assert(CTQ_CTX_WORDS % PUSH_GROUP == 0u, "transfers are whole groups");
  _Static_assert(CTQ_B_WORDS % PUSH_GROUP == 0u, "transfers are whole groups");
  _Static_assert(CTQ_CTX_WORDS >= CTQ_ENTRIES, "the first block is pushed whole");
  _Static_assert(CTQ_B_WORDS >= CTQ_ENTRIES, "the first block is pushed whole");
  if (n < CTQ_ENTRIES || n % PUSH_GROUP != 0u) return PUSH_FAIL_SIZE;
  if (idscp_ctq_status() & IDSCP_CTQ_STATUS_BUSY_MASK) return PUSH_FAIL_BUSY_BEFORE;
  __asm__ volatile(
      "  .option push\n"
      "  .option norvc\n"
      /* Before CONFIG (outside the transfer's latency): fin = 6f - n word entries, the first
       * group's words in registers. */
      "  mv t0, %[left]\n" MUL_WORD_BYTES("t0")
      "  lla %[fin], 6f\n"
      "  sub %[fin], %[fin], t0\n" PUSH_FIRST_LOADS
      /* The block starts 8-byte aligned (the fetch block), and so do its group entries. */
      "  .balign 8\n"
      "  sw %[cfg], %[config](%[base])\n"
      /* From here on cfg holds CTQ_ENTRIES (RV32E has too few registers for both). */
      "  li %[cfg], %[entries]\n" PUSH_BLOCK
      "6:\n"
      "  beqz %[left], 5f\n"
      /* A round. Fast path, the last round: with the transfer running and level <=
       * CTQ_ENTRIES - left (ra), every word left fits: jump to fin (the entry that pushes left
       * words to the end of the block). */
      "2:\n"
      "  lw t0, %[status](%[base])\n"
      "  sub ra, %[cfg], %[left]\n"
      "  andi t1, t0, %[busy] | %[level]\n"
      "  addi t1, t1, -%[busy]\n"
      "  bltz t1, 8f\n"
      "  blt ra, t1, 8f\n"
      "  jr %[fin]\n"
      /* Otherwise (t0 = STATUS): stop unless running; room = CTQ_ENTRIES - level rounded down
       * to whole groups (less than left here); with room 0 read STATUS again, else jump room
       * words before the end of the block. */
      "8:\n"
      "  andi t1, t0, %[busy]\n"
      "  beqz t1, 9f\n"
      "  andi t0, t0, %[level]\n"
      "  sub t0, %[cfg], t0\n"
      "  andi t0, t0, -%[group]\n"
      "  beqz t0, 3f\n" MUL_WORD_BYTES("t0")
      "  lla t1, 6b\n"
      "  sub t0, t1, t0\n"
      "  jr t0\n"
      /* A forward branch that is not taken costs 1 cycle, a backward one 6. */
      "3:\n"
      "  j 2b\n"
      "5:\n"
      "  lw t0, %[status](%[base])\n"
      "9:\n"
      "  mv %[st], t0\n"
      "  .option pop\n"
      : [ptr] "+r"(ptr), [left] "+r"(left), [fin] "=&r"(fin), [st] "=r"(st), [cfg] "+r"(cfg)
      : [base] "r"(base), [entries] "i"(CTQ_ENTRIES), [config] "i"(IDSCP_CTQ_CONFIG),
        [push] "i"(IDSCP_CTQ_PUSH), [status] "i"(IDSCP_CTQ_STATUS),
        [busy] "i"(IDSCP_CTQ_STATUS_BUSY_MASK), [level] "i"(IDSCP_CTQ_STATUS_LEVEL_MASK),
        [group] "i"(PUSH_GROUP), [gbytes] "i"(PUSH_GROUP_BYTES)
      : "ra", "t0", "t1", "t2", "s0", "s1", "a2", "memory");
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
