/* dbg_claim_test.h: constants shared by the programs of the debug-read test (cc_dbg_claim.c,
 * dbg_claim_cmp.c) and its testbench (dv/unit/top_dbg_claim holds the same numbers).
 * Built for server-main (hart 1 from ITCM offset 0x2000) or, with DBGC_BRINGUP_MIN, for
 * bringup-min (hart 1 from cacheable external memory: the firmware maps segment 8). */
#ifndef DBG_CLAIM_TEST_H
#define DBG_CLAIM_TEST_H

#ifdef DBGC_BRINGUP_MIN
#define DBGC_CMP_ENTRY 0x80000000u
#else
#define DBGC_CMP_ENTRY 0x00002000u
#endif
#define DBGC_HART 1u      /* the target: compute hart 1 */
#define DBGC_SRC 5u       /* a level source present in both configurations */
#define DBGC_PRIO 3u
#define DBGC_CLAIM_VALUE (0x80000000u | DBGC_SRC) /* T_CLAIM: [31] valid, [5:0] source */
#define DBGC_MAX_POLLS 400000u
#define DBGC_SEG8_VALUE (0x008u | IDSCP_SEG_CACHEABLE | IDSCP_SEG_CMP_ENABLE)

/* Handshake words: IDSCP_MARK(0) by the firmware, IDSCP_MARK(1) by hart 1, IDSCP_MBOX_AUX(0)
 * by the testbench (a write through the AXI subordinate). */
#define DBGC_MARK_SETUP 0x41u   /* firmware: source, priority and hart 1's enable set */
#define DBGC_MARK_PENDING 0x42u /* hart 1: meip seen */
#define DBGC_MARK_CLAIMED 0x43u /* hart 1: claimed */
#define DBGC_GO 0x60u           /* testbench: debug reads done, hart 1 may claim */
#define DBGC_LOWERED 0x61u      /* testbench: the source's input is low again */

/* Hart 1's fail bits. */
#define DBGC_FAIL_TIMEOUT 0x1u
#define DBGC_FAIL_MEIP 0x2u
#define DBGC_FAIL_CLAIM 0x4u
#define DBGC_FAIL_PENDING 0x8u

#endif
