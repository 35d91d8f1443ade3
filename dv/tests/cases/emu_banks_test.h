/* emu_banks_test.h: constants shared by the firmware emu_banks_cc.c, the compute program
 * emu_banks_cmp.c and the testbench class idscp_top_emu_banks_test (test top_emu_banks). Build
 * with -DEB_BRINGUP_MIN for bring-up (4 KB DTCM, two record banks).
 * Words with a persistent single-bit error (a check bit flipped by the injection registers when
 * the control core stores them; reads never rewrite a TCM word while the scrubber is off, and a
 * D-cache line keeps its word until it is evicted): every read of them is one corrected event. */
#ifndef EMU_BANKS_TEST_H
#define EMU_BANKS_TEST_H

#define EB_ITCM_WORD 0x00000F00u /* ITCM row lane 0: the control core's loads (ccd) */
#define EB_D0_WORD 0x00100100u   /* DTCM bank 0: compute hart 1's loads (cmpd) */
#ifdef EB_BRINGUP_MIN
#define EB_D1_WORD 0x00100C00u /* DTCM bank 1: the testbench's bursts (AXI subordinate) */
#define EB_BANKS 2u
#else
#define EB_D1_WORD 0x00110100u
#define EB_BANKS 8u
#endif
#define EB_DC_LINE 0x80040000u /* cacheable: compute hart 2's loads of word 0 (D-cache hits) */
#define EB_VALUE(k) (0x5AC30000u | ((k) << 8) | 0x96u)
#define EB_CHECK_BIT 34u /* SECDED check bit 2: the data read stay correct */

/* Thresholds: every bank first reaches EB_T_WRITE through count writes; the banks with sources
 * (all active at once) then count to EB_T_TRAFFIC; the busiest bank starts from EB_SAT_START
 * with threshold 0xFFFF (saturation with several events in one cycle). */
#define EB_T_WRITE 5u
#define EB_T_TRAFFIC 150u
#define EB_SAT_START 0xFFF0u
#define EB_COUNT_MAX 0xFFFFu
#define EB_HART_LOADS 600u /* loads of each compute hart */
#define EB_CC_LOADS 400u   /* loads of the control core */

/* Mailbox words IDSCP_MBOX_AUX(k). */
#define EB_AUX_GO 0u        /* control core -> harts: run the loads */
#define EB_AUX_HART(h) (h)  /* hart h: 1 when its loads are done */
#define EB_AUX_BENCH 3u     /* testbench -> control core: its bursts are done */
#define EB_AUX_IRQ(b) (4u + (b)) /* threshold interrupts handled per bank */
#define EB_GO_MAGIC 0x60u
#define EB_BENCH_MAGIC 0xB0B5u

/* Phase markers (IDSCP_MARK(0)). */
#define EB_PHASE_WRITES 0x81u  /* count writes reach every bank's threshold */
#define EB_PHASE_TRAFFIC 0x82u /* every source reads its word; the testbench bursts now */
#define EB_PHASE_DRAIN 0x83u
#define EB_PHASE_END 0x8Fu

#endif
