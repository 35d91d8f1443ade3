/* dbg_muldiv_test.h: constants shared by the control-core firmware of the debug halt test with
 * multiplies and divides (dbg_muldiv_cc.c) and its testbench (dv/unit/top_dbg_muldiv holds the
 * same numbers). */
#ifndef DBG_MULDIV_TEST_H
#define DBG_MULDIV_TEST_H

#define DBGM_ITERS 48u            /* loop iterations, eight M operations each */
#define DBGM_SEED 0x1234ABCDu     /* operand LFSR start value */
#define DBGM_POLY 0xEDB88320u     /* operand LFSR feedback (right shift) */
#define DBGM_AUX_SUM 0u           /* IDSCP_MBOX_AUX word: checksum of every result */
#define DBGM_AUX_ITERS 1u         /* IDSCP_MBOX_AUX word: iterations run */

#endif
