/* emu_test.h: constants shared by the control-core firmware (cc_emu.c) and the compute program
 * (emu_cmp.S, emu_cmp.c) of the error-management test, and by its testbench
 * (dv/unit/top_emu/ holds the same numbers). Server-main configuration (eight record banks). */
#ifndef EMU_TEST_H
#define EMU_TEST_H

#define EMU_HARTS 0x1Eu /* compute harts 1..4 */
#define EMU_FIRST_HART 1u
#define EMU_LAST_HART 4u
#define EMU_CACHE_HART 1u

/* TCM test words: ITCM lane 0 and lane 1 of one row, DTCM bank 0 and bank 1 (server-main:
 * 128 KB DTCM, bank 1 from offset 0x10000, below the private window at 0x1C000). */
#define EMU_ITCM_WORD0 0x0000C000u
#define EMU_ITCM_WORD1 0x0000C00Cu
#define EMU_DTCM0_WORD 0x00104000u
#define EMU_DTCM1_WORD 0x00114000u
/* Words of the scrubber test (one per array) and the word of the store collision. */
#define EMU_SCRUB_ITCM 0x0000D000u
#define EMU_SCRUB_DTCM0 0x00105000u
#define EMU_SCRUB_DTCM1 0x00117000u
#define EMU_SCRUB_RACE 0x00105100u
#define EMU_SCRUB_WORDS 3u
/* Store-against-write-back trials and the mailbox word of their write-back count. */
#define EMU_RACE_TRIALS 16u
#define EMU_RACE_AUX 7u

/* Compute program: normal entry, register-file entry (fixed addresses, link_cmp_emu.ld). The
 * register-file entry writes t0 (x5) with RF_VALUE, runs EMU_RF_NOPS nops (so that the read
 * comes from the array, not from a bypass) and reads t0 at EMU_RF_READ_PC (32-bit encodings). */
#define EMU_CMP_ENTRY 0x00002000u
#define EMU_RF_ENTRY 0x00006000u
#define EMU_RF_NOPS 8u
#define EMU_RF_INSN_BYTES 4u
#define EMU_RF_READ_PC (EMU_RF_ENTRY + EMU_RF_INSN_BYTES * (1u + EMU_RF_NOPS))
#define EMU_RF_REG 5u
#define EMU_RF_VALUE 0x5A5u

/* Cacheable external memory (segment 8) of the cache tests: data lines (D-cache) and code
 * lines (I-cache), each 32 bytes, contents in the compute image (emu_cmp.c). */
#define EMU_EXT_DC_DATA_LINE 0x80010000u
#define EMU_EXT_DC_TAG_LINE 0x80010400u
#define EMU_EXT_IC_DATA_LINE 0x80020000u
#define EMU_EXT_IC_TAG_LINE 0x80020400u
#define EMU_LINE_BYTES 32u
#define EMU_LINE_WORDS 8u
#define EMU_EXT_WORD(i) (0xE0E00000u + 0x01010101u * (i))

/* Commands of the control core to the cache hart (IDSCP_MBOX_AUX(0)) and its acknowledges
 * (IDSCP_MARK(EMU_CACHE_HART)). */
#define EMU_CMD_DC_DATA 0xC1u
#define EMU_CMD_DC_TAG 0xC2u
#define EMU_CMD_IC_DATA 0xC3u
#define EMU_CMD_IC_TAG 0xC4u
#define EMU_CMD_END 0xCFu
#define EMU_ACK(cmd) ((cmd) | 0x100u)
#define EMU_IC_PROBE_VALUE 0x2Au

/* Phase markers of the control core (IDSCP_MARK(0)): the testbench measures the latency of the
 * double-bit read that follows each of the first three. */
#define EMU_PHASE_ITCM_DOUBLE 0xE1u
#define EMU_PHASE_DTCM0_DOUBLE 0xE2u
#define EMU_PHASE_DTCM1_DOUBLE 0xE3u
#define EMU_PHASE_RF 0xE4u
#define EMU_PHASE_CACHES 0xE5u
#define EMU_PHASE_SCRUB 0xE6u
#define EMU_PHASE_RACE 0xE7u
#define EMU_PHASE_RACE_DONE 0xE8u
#define EMU_PHASE_END 0xEFu

#endif
