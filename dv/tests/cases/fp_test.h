/* fp_test.h: constants shared by the programs of the per-hart fast-page and context-queue tests
 * (top_fp_wait: cc_fp_wait.c, fp_wait_cmp.c; top_ctq_deadlock: cc_ctq_deadlock.c,
 * ctq_deadlock_cmp.c; top_ctq_full: cc_ctq_full.c) and by their testbench classes
 * (dv/unit/top_fp_wait, top_ctq_deadlock, top_ctq_full hold the same numbers).
 * Built for server-main (compute harts 1..4, a 16-entry queue, code from ITCM offset 0x2000) or,
 * with FP_BRINGUP_MIN, for bringup-min (harts 1 and 2, 4 entries, code in cacheable external
 * memory: the firmware maps segment 8). */
#ifndef FP_TEST_H
#define FP_TEST_H

#ifdef FP_BRINGUP_MIN
#define FP_HARTS 0x6u /* compute harts 1 and 2 */
#define FP_LAST_HART 2u
#define FP_ENTRIES 4u
#define FP_CMP_ENTRY 0x80000000u
#else
#define FP_HARTS 0x1Eu /* compute harts 1..4 */
#define FP_LAST_HART 4u
#define FP_ENTRIES 16u
#define FP_CMP_ENTRY 0x00002000u
#endif
#define FP_FIRST_HART 1u
#define FP_SEG8_VALUE (0x008u | IDSCP_SEG_CACHEABLE | IDSCP_SEG_CMP_ENABLE)
#define FP_MAX_POLLS 400000u

/* Context-queue fields of the CTQ chapter: STATUS [7:0] level, [8] busy, [9] done, [10] aborted,
 * [11] overflow (sticky: a push found no room and was refused), [31:16] words still to be pushed;
 * CMD bit 0 abort, bit 2 clear overflow. Fast-page CTQ_STATUS: [7:0] words available to the
 * hart, [8] destination, [9] aborted. */
#define FP_ST_LEVEL_MASK 0xFFu
#define FP_ST_BUSY_MASK 0x100u
#define FP_ST_DONE_MASK 0x200u
#define FP_ST_ABORTED_MASK 0x400u
#define FP_ST_OVERFLOW_MASK 0x800u
#define FP_ST_TO_PUSH_SHIFT 16
#define FP_CMD_ABORT 0x1u
#define FP_CMD_CLEAR_OVERFLOW 0x4u
#define FP_HST_AVAIL_MASK 0xFFu
#define FP_HST_DEST_MASK 0x100u
#define FP_HST_ABORTED_MASK 0x200u

/* Words of a transfer: word i of the transfer of a seed. */
#define FP_WORD_STEP 0x01010101u
#define FP_SEED_WAIT 0x3A170000u
#define FP_SEED_DEADLOCK 0xDEAD0000u
#define FP_SEED_FULL 0xF0110000u
#ifndef __ASSEMBLER__
static inline unsigned fp_word(unsigned seed, unsigned i) { return seed + i * FP_WORD_STEP; }
#endif

/* top_fp_wait: hart 1 pops the FP_ENTRIES pushed words, then waits in a pop on its empty view
 * while harts 2..N run FP_WAIT_ITER iterations of a CTQ_STATUS read and a heartbeat write, with a
 * pop of one of their available words every FP_WAIT_POP_EVERY iterations, monitored by the
 * watchdog (stage-1 limit FP_WAIT_STAGE1 clk_aon cycles, four clk_core cycles each). After the
 * harts' loops the firmware pushes the last word, which ends hart 1's wait. */
#define FP_WAIT_WORDS (FP_ENTRIES + 1u)
#define FP_WAIT_ITER 240u
#define FP_WAIT_POP_EVERY (FP_WAIT_ITER / FP_ENTRIES)
#define FP_WAIT_STAGE1 100u
#define FP_WAIT_STAGE2 0xFFFFFu
#define FP_MARK_WAIT 0x21u    /* hart 1: the next pop waits on the empty view */
#define FP_MARK_READY 0x22u   /* harts 2..N: loop starts */
#define FP_MARK_LOOPED 0x23u  /* harts 2..N: loop done, heartbeats go on until FP_STOP */
#define FP_STOP 0x5709u       /* AUX(0), written by the firmware: the harts stop */

/* top_ctq_deadlock: a broadcast of FP_DL_WORDS words to every hart; the firmware pushes only
 * while STATUS.level is below FP_ENTRIES. Hart 1 pops every word as it comes (it waits in a pop
 * on its empty view whenever it is ahead); harts 2..N start when hart 1 has popped FP_ENTRIES
 * words (the queue is full of words they have not read) and read CTQ_STATUS on the fast-page bus
 * before each pop. */
#define FP_DL_WORDS (3u * FP_ENTRIES + 3u)
#define FP_MARK_DL_AHEAD 0x31u /* hart 1: popped FP_ENTRIES words */

/* top_ctq_full: CONFIG of FP_FULL_WORDS words to every hart; the harts are never started. */
#define FP_FULL_WORDS (FP_ENTRIES + 4u)

/* Per-hart result: the sum of the words the hart popped; fail bits in AUX(h). */
#define FP_FAIL_VALUE 0x1u
#define FP_FAIL_STATUS 0x2u
#define FP_FAIL_TIMEOUT 0x4u

#endif
