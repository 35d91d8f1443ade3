/* emu_seq_test.h: constants shared by the firmware emu_seq_cc.c and the testbench class
 * idscp_top_emu_seq_test (test top_emu_seq). Register fields from the EMU chapter
 * (doc/units/emu.rst): B_STATUS[23:16] record sequence number, EMU_STALE_CLEARS at 0x804, INJ
 * bit indices [8:2] and [15:9]. */
#ifndef EMU_SEQ_TEST_H
#define EMU_SEQ_TEST_H

/* Two words of DTCM bank 0 that no code or data of the image uses: the corrected word (read by
 * the firmware) and the uncorrectable word (read by the testbench through the AXI subordinate
 * between the firmware's read of B_STATUS and its clear). */
#define EMU_SEQ_WORD_CE 0x00104900u
#define EMU_SEQ_WORD_UE 0x00104904u
#define EMU_SEQ_VALUE_CE 0x5AC3961Eu
#define EMU_SEQ_VALUE_UE 0xA53C69E1u

/* Phase markers (IDSCP_MARK(0)). */
#define EMU_SEQ_PHASE_SETUP 0x81u
#define EMU_SEQ_PHASE_READ 0x82u /* B_STATUS read; the testbench provokes the event now */
#define EMU_SEQ_PHASE_CLEAR 0x83u
#define EMU_SEQ_PHASE_END 0x8Fu

/* Mailbox words IDSCP_MBOX_AUX(k). */
#define EMU_SEQ_AUX_GO 0u     /* written by the testbench once the event is in the record */
#define EMU_SEQ_AUX_SEQ0 1u   /* B_STATUS of the firmware's first read */
#define EMU_SEQ_AUX_SEQ1 2u   /* B_STATUS after the stale clear */
#define EMU_SEQ_AUX_STALE 3u  /* EMU_STALE_CLEARS: before, after the stale clear, at the end */
#define EMU_SEQ_AUX_END 6u    /* B_STATUS after the matching clear */
#define EMU_SEQ_GO_MAGIC 0x60A11E57u

#endif
