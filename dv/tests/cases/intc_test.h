/* intc_test.h: constants shared by the control-core firmware (cc_intc.c), the compute program
 * (intc_cmp.c), their common hart code (intc_hart.c) and the testbench of the interrupt test
 * (dv/unit/top_intc/ holds the same numbers). Server-main: 64 sources, targets 0..4, compute
 * code from the ITCM. Built with INTC_BRINGUP_MIN: 16 sources, targets 0..2, compute code in
 * cacheable external memory (the bring-up ITCM is 4 KB; the firmware maps segment 8) and the
 * acknowledge words inside the 4 KB DTCM. */
#ifndef INTC_TEST_H
#define INTC_TEST_H

#ifdef INTC_BRINGUP_MIN
#define INTC_NUM_TARGETS 3u /* hart 0 (control core) and compute harts 1 and 2 */
#define INTC_CMP_HARTS 0x6u
#define INTC_NUM_SOURCES 16u
/* Every fourth source edge triggered: with three targets, every third would give the edge
 * sources all to target 0. */
#define INTC_EDGE_EVERY 4u
#define INTC_CMP_ENTRY 0x80000000u
#else
#define INTC_NUM_TARGETS 5u /* hart 0 (control core) and compute harts 1..4 */
#define INTC_CMP_HARTS 0x1Eu
#define INTC_NUM_SOURCES 64u
#define INTC_EDGE_EVERY 3u
#define INTC_CMP_ENTRY 0x00002000u
#endif
#define INTC_PRIO_LEVELS 7u
/* Source s: owned (enabled) by target s % INTC_NUM_TARGETS, priority 1 + s % 7, edge triggered
 * when s % INTC_EDGE_EVERY == 0 (level otherwise). */
#define INTC_OWNER(s) ((s) % INTC_NUM_TARGETS)
#define INTC_PRIO(s) (1u + (s) % INTC_PRIO_LEVELS)
#define INTC_IS_EDGE(s) (((s) % INTC_EDGE_EVERY) == 0u)

/* The handler's acknowledge of a claimed source s: the word at INTC_ACK_BASE + 4s takes
 * (target << INTC_ACK_TARGET_SHIFT) | (claims of s so far). The testbench releases a level
 * source when it sees this store; the handler waits INTC_COMPLETE_DELAY loops before the
 * complete, so that the released input has passed the synchronizer. */
#ifdef INTC_BRINGUP_MIN
#define INTC_ACK_BASE 0x00100400u
#else
#define INTC_ACK_BASE 0x00110000u
#endif
#define INTC_ACK_TARGET_SHIFT 8
#define INTC_COMPLETE_DELAY 16u

/* Timer phase: hart h sets MTIMECMP(h) = mtime + INTC_TIMER_BASE + h * INTC_TIMER_STEP and
 * sleeps; its handler must see mtime >= the compare and below it + INTC_TIMER_SLACK. */
#define INTC_TIMER_BASE 400u
#define INTC_TIMER_STEP 150u
#define INTC_TIMER_SLACK 2000u

/* Markers IDSCP_MARK(h); software-interrupt counts in IDSCP_MBOX_AUX(h). */
#define INTC_MARK_READY 0x31u      /* enables set, sleeping: external sources may start */
#define INTC_MARK_TIMER_DONE 0x32u /* timer interrupt taken */
#define INTC_MARK_DONE 0x33u
/* The first software interrupt of each hart ends the external phase (the testbench writes
 * MSIP); the second comes from the control core. */
#define INTC_MSI_END_EXT 1u
#define INTC_MSI_END 2u

/* Failure bits of a hart. */
#define INTC_FAIL_FOREIGN 0x1u /* claimed a source it does not own */
#define INTC_FAIL_TIMER 0x2u   /* timer interrupt outside [compare, compare + slack) */
#define INTC_FAIL_CAUSE 0x4u   /* unexpected trap */
#define INTC_FAIL_ROUND 0x8u   /* control core: a hart missed its second software interrupt */

#endif
