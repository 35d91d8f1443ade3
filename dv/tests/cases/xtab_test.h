/* xtab_test.h: constants shared by the firmware xtab_cc.c, the compute program xtab_cmp.c and
 * the testbench class idscp_top_axi_xtab_test (test top_axi_xtab). Server-main runs harts 1..4
 * (the default), bring-up harts 1 and 2 (build with -DXTAB_BRINGUP_MIN). XTAB fields from the AXI
 * chapter (doc/units/axi.rst, Segment-table register block): [4:0] entries in use, [8] full,
 * [20:16] held slots; a write of bit 0 retires the table. */
#ifndef XTAB_TEST_H
#define XTAB_TEST_H

/* The timed-out ID table has 8 entries; every silent round of a hart adds two IDs (a D-cache
 * refill and an uncached load, both of the hart's current epoch), so the table fills after
 * XTAB_ROUNDS rounds of every hart, each round after a restart (a new epoch, new IDs). Compute
 * code runs from ITCM offset 0x2000 in server-main and from external memory in bring-up (4 KB
 * ITCM). */
#ifdef XTAB_BRINGUP_MIN
#define XTAB_HARTS 0x6u
#define XTAB_NUM_HARTS 2u
#define XTAB_ENTRY 0x80000000u
#else
#define XTAB_HARTS 0x1Eu
#define XTAB_NUM_HARTS 4u
#define XTAB_ENTRY 0x2000u
#endif
#define XTAB_TABLE_ENTRIES 8u
#define XTAB_ROUNDS (XTAB_TABLE_ENTRIES / (2u * XTAB_NUM_HARTS))
/* Silent subordinates (the testbench's AXI memory never answers these addresses): one D-cache
 * line per hart in the cacheable segment 8 (its next line is answered, so a prefetch of it is
 * not silent), one device word per hart in segment 9, and the control core's device word. */
#define XTAB_SILENT_LINE(h) (0x80080000u + 0x100u * (h))
#define XTAB_SILENT_DEV(h) (0x90080000u + 0x100u * (h))
#define XTAB_SILENT_CC 0x90081000u
#define XTAB_NORMAL_CC 0x90000100u
/* Work of the second run of every hart: a buffer in the cacheable segment 8. */
#define XTAB_WORK(h) (0x80010000u + 0x1000u * (h))
#define XTAB_WORK_WORDS 64u
#define XTAB_RESULT(h) (0x5A000000u | ((h) << 16) | XTAB_WORK_WORDS)
#define XTAB_TIMEOUT 1000u /* cycles */

/* Mailbox words IDSCP_MBOX_AUX(k). */
#define XTAB_AUX_CMD 0u      /* control core -> harts: 0 silent round, 1 work run */
#define XTAB_AUX_HART(h) (h) /* hart h: its fault count after each silent-run fault */
#define XTAB_AUX_FULL 5u     /* XTAB with the table full, before the ninth time-out */
#define XTAB_AUX_HELD 6u     /* XTAB after the ninth time-out */
#define XTAB_AUX_GO 7u       /* testbench -> control core: the silent paths are reset */
#define XTAB_GO_MAGIC 0x7AB1E5E7u
#define XTAB_CMD_WORK 1u

/* Phase markers (IDSCP_MARK(0)). */
#define XTAB_PHASE_SILENT 0xA1u
#define XTAB_PHASE_FULL 0xA2u
#define XTAB_PHASE_WORK 0xA3u
#define XTAB_PHASE_RETIRE_REQ 0xA4u /* the testbench resets the silent paths now */
#define XTAB_PHASE_RETIRED 0xA5u
#define XTAB_PHASE_END 0xAFu

#endif
