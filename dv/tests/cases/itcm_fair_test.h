/* itcm_fair_test.h: constants shared by the firmware itcm_fair_cc.c, the compute program
 * itcm_fair_cmp.S and the testbench class idscp_top_itcm_fair_test (test top_itcm_fair,
 * server-main, compute harts 1..4; no C suffixes: the assembler reads this file too).
 * Every hart starts at FAIR_ENTRY (ITCM) and branches by mhartid: harts 1 and 2 to a `j .` in
 * cacheable external memory (FAIR_EXT_SPIN, I-cache hits), hart 3 to a `j .` in the ITCM, hart 4
 * to its loop in the ITCM (FAIR_ADDI addi of 1 to x5, a sw of x5 to FAIR_WORD in the DTCM and a
 * j back), all 32-bit instructions. A restart of hart 4 starts it at FAIR_ENTRY again. */
#ifndef ITCM_FAIR_TEST_H
#define ITCM_FAIR_TEST_H

#define FAIR_ENTRY 0x00000C00
#define FAIR_HARTS 0x1E
#define FAIR_RESTART_HART 4
#define FAIR_EXT_SPIN 0x80000000
#define FAIR_WORD 0x00100100
#define FAIR_ADDI 12

/* Command word IDSCP_MBOX_AUX(FAIR_AUX_CMD), written by the testbench: bits [7:0] the command,
 * bits [15:8] a sequence number (the firmware acts on each new value once). */
#define FAIR_AUX_CMD 0
#define FAIR_CMD_MASK 0xFF
#define FAIR_CMD_RESTART 1 /* restart hart FAIR_RESTART_HART at FAIR_ENTRY */
#define FAIR_CMD_STOP 2    /* clear every RUN bit and end with the verdict */
/* IDSCP_MBOX_AUX(FAIR_AUX_RESTARTS): restarts of hart FAIR_RESTART_HART done by the firmware. */
#define FAIR_AUX_RESTARTS 1

#endif
