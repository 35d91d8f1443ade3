/* restart_unc_test.h: constants shared by the firmware restart_unc_cc.c, the compute program
 * restart_unc_cmp.S and the testbench class idscp_top_restart_unc_test (test top_restart_unc,
 * hart 1, both configurations; no C suffixes: the assembler reads this file too).
 * Hart 1 starts at RU_ENTRY and loads from RU_SILENT (segment 9, device memory open to the
 * compute harts), where the testbench's AXI memory never answers (or answers late with a marker
 * value). When the testbench sees that load's AR it writes the go word; the control core then
 * restarts hart 1 at RU_NEW_ENTRY, whose program loops over a read of INTC T_THRESHOLD[1]
 * (RU_THRESH_ADDR, set to RU_THRESH by the firmware), a fast-page HEARTBEAT write, an AMOADD of 1
 * to RU_AMO_WORD in the DTCM and a device load of RU_DEV (answered, RU_DEV_VALUE), checks every
 * value and ends when the testbench writes the stop word. */
#ifndef RESTART_UNC_TEST_H
#define RESTART_UNC_TEST_H

#define RU_ENTRY 0x00000C00
#define RU_NEW_ENTRY 0x00000C40
#define RU_SILENT 0x90F00000
#define RU_DEV 0x90000100
#define RU_DEV_VALUE 0x5EC0D0E9
#define RU_THRESH_ADDR 0x00200228
#define RU_THRESH 5
#define RU_AMO_WORD 0x00100100

/* Mailbox words IDSCP_MBOX_AUX(k). */
#define RU_AUX_PARAM 0 /* testbench -> control core: AXI response TIMEOUT (cycles, 0 = off) */
#define RU_AUX_GO 1    /* testbench -> control core: RU_GO_MAGIC, restart hart 1 now */
#define RU_AUX_STOP 2  /* testbench -> hart 1: nonzero ends the new program's loop */
#define RU_AUX_ITERS 3 /* hart 1: loop iterations of the new program */
#define RU_AUX_BAD 4   /* hart 1: the first wrong value (0 when none) */
#define RU_AUX_EVENT 5 /* control core: run-controller EVENT after the restart */
#define RU_AUX_FLAGS 6 /* control core: heartbeat FLAGS after hart 1's exit */
#define RU_GO_MAGIC 0x60AD0001

/* The new program's exit word value (IDSCP_MBOX_EXIT(1)): 1 pass, else (code << 1) | 1 with
 * code 1 a wrong T_THRESHOLD value, 2 a wrong AMO old value, 3 a wrong device word. */
#define RU_BAD_THRESH 1
#define RU_BAD_AMO 2
#define RU_BAD_DEV 3

#endif
