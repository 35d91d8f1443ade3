/* ctq_test.h: constants shared by the control-core firmware (cc_ctq.c) and the compute program
 * (ctq_cmp.S, ctq_cmp.c) of the context-queue test, and by its testbench
 * (dv/unit/top_ctq/idscp_top_ctq_test.sv holds the same numbers).
 * A context is CTQ_CTX_WORDS words: word 0 the resume PC, word i (1..31) the value of x<i>. */
#ifndef CTQ_TEST_H
#define CTQ_TEST_H

/* Built for server-main (compute harts 1..4, a 16-entry queue, code from the ITCM) or, with
 * CTQ_BRINGUP_MIN, for bringup-min (harts 1 and 2, 4 entries, 4 KB ITCM: code in external
 * memory, the broadcast wait, the pops and the resume and context-load code in the ITCM above
 * the firmware; ctq_cmp_2.ld). */
#ifdef CTQ_BRINGUP_MIN
#define CTQ_HARTS 0x6u /* compute harts 1 and 2 */
#define CTQ_LAST_HART 2u
#define CTQ_ENTRIES 4u
#else
#define CTQ_HARTS 0x1Eu /* compute harts 1..4 */
#define CTQ_LAST_HART 4u
#define CTQ_ENTRIES 16u
#endif
#define CTQ_FIRST_HART 1u
#define CTQ_CTX_WORDS 32u
#define CTQ_HALF_WORDS (CTQ_CTX_WORDS / 2u)
/* Words of the aborted broadcast that are pushed: half the context, at most the queue's
 * entries (the other destinations do not pop before the abort, so no entry frees: a further
 * word would find no room, and the firmware, which pushes only into free entries, would wait
 * for room in front of the abort). CTQ_ENTRIES is the queue depth of the configuration; the
 * programs are built with IDSCP_CTQ_ENTRIES, the driver's depth, set to the same value
 * (programs.mk; cc_ctq.c checks that they agree). */
#define CTQ_B_WORDS (CTQ_HALF_WORDS < CTQ_ENTRIES ? CTQ_HALF_WORDS : CTQ_ENTRIES)
/* Fixed code addresses (link_cmp_ctq.ld, ctq_cmp_2.ld): the resume PC every context carries,
 * and the restart entry that loads a context after a run-controller restart. */
#ifdef CTQ_BRINGUP_MIN
#define CTQ_ENTRY_PC 0x80000000u
#define CTQ_RESUME_PC 0x00000D00u
#define CTQ_LOAD_PC 0x00000E00u
#else
#define CTQ_ENTRY_PC 0x00002000u
#define CTQ_RESUME_PC 0x00007000u
#define CTQ_LOAD_PC 0x00007100u
#endif
/* Per-hart save area of the registers found at the resume PC (mscratch points at it). */
#define CTQ_SAVE_BYTES_LOG2 7

/* Phases (the hart's count of resumes at the resume PC and the markers IDSCP_MARK(h)). */
#define CTQ_MARK_READY 0x11u      /* waiting for the broadcast */
#define CTQ_MARK_A_DONE 0x12u     /* broadcast context checked */
#define CTQ_MARK_B_HALF 0x13u     /* hart 1: half of the aborted context popped */
#define CTQ_MARK_B_DONE 0x14u     /* abort outcome checked */
#define CTQ_MARK_C_DONE 0x15u     /* restart context checked */
/* Written by the firmware to IDSCP_MBOX_AUX(0) after the abort. */
#define CTQ_ABORT_FLAG 0xAB0A7u

/* Context values: broadcast (phase A), aborted broadcast (phase B), per-hart restart (C). */
#define CTQ_SEED_A 0x5EED0000u
#define CTQ_SEED_B 0xB0B00000u
#define CTQ_SEED_C 0xC0C00000u
#define CTQ_WORD_STEP 0x01010101u
#define CTQ_HART_SHIFT 20
#ifndef __ASSEMBLER__
static inline unsigned ctq_ctx_value(unsigned seed, unsigned hart, unsigned i) {
  return seed + (hart << CTQ_HART_SHIFT) + i * CTQ_WORD_STEP;
}
#endif

/* Per-hart result bits (0 = pass). */
#define CTQ_FAIL_A_VALUE 0x001u
#define CTQ_FAIL_B_WORDS 0x002u
#define CTQ_FAIL_B_TRAPS 0x004u
#define CTQ_FAIL_B_CAUSE 0x008u
#define CTQ_FAIL_B_TVAL 0x010u
#define CTQ_FAIL_B_AVAIL 0x020u
#define CTQ_FAIL_C_VALUE 0x040u
#define CTQ_FAIL_PHASE 0x080u
#define CTQ_FAIL_B_IRQ 0x100u /* hand-over interrupt pending after the abort */

#endif
