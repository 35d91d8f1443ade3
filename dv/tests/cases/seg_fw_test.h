/* seg_fw_test.h: constants shared by the firmware seg_fw_cc.c, the compute program seg_fw_cmp.c
 * and the testbench class idscp_top_seg_fw_test (test top_seg_fw: segment-table and firewall
 * window changes under traffic). Build parameter CMP_HARTS; -DSF_BRINGUP_MIN for bring-up (4 KB
 * DTCM).
 * The control core runs SF_STEPS steps; step k sets segment 10's attributes (kind
 * SF_SEG10_KIND(k): 0 cacheable, 1 device, 2 non-cacheable, 3 cacheable with compute access
 * disabled), segment 11's compute access enable (device, SF_SEG11_EN(k)) and the private window
 * (SF_COVER(k): moved down over the harts' firewall words, else at its reset value). The epoch
 * word is 2k while step k is being written and 2k + 1 once its registers have been read back;
 * SF_E_DONE ends the harts' loops. */
#ifndef SEG_FW_TEST_H
#define SEG_FW_TEST_H

#define SF_STEPS 8u
#define SF_SEG10_KINDS 0x1CE4u /* 2 bits per step: 0 1 2 3 0 3 1 0 */
#define SF_SEG10_KIND(k) ((SF_SEG10_KINDS >> (2u * (k))) & 3u)
#define SF_SEG10_EN(k) (SF_SEG10_KIND(k) != 3u)
#define SF_SEG11_ENS 0xCDu /* bit k */
#define SF_SEG11_EN(k) ((SF_SEG11_ENS >> (k)) & 1u)
#define SF_COVERS 0x4Au /* bit k */
#define SF_COVER(k) ((SF_COVERS >> (k)) & 1u)
#define SF_E_DONE 0xFFFFu
/* Wait of step k in the control core's loop turns. */
#define SF_WAIT(k) (700u + 150u * (((k) * 5u) % 7u))
/* After the steps, SF_RACES changes follow each other quickly (the epoch stays even, so the harts
 * check nothing themselves): change r sets segment 10 to kind r % 4, segment 11's enable to
 * r % 2 and the window over the firewall words when (r / 2) % 2, then waits SF_RACE_WAIT(r)
 * turns. The testbench checks every access of this phase at the AXI manager and the TCM. */
#define SF_RACES 64u
#define SF_RACE_WAIT(r) (12u + ((r) * 7u) % 41u)

/* Segment 10: read-only words in external memory, SF_PAT(a) at address a (the testbench loads
 * them); hart h reads word 0 of line i % 8 of its 256 bytes. Segment 11: device stores, hart h's
 * word i % 8 of its 256 bytes, always the value SF_ST_VAL(a) (which the testbench also loads, so
 * that a store the AXI manager refuses leaves the same contents). */
#define SF_SEG10 0xA0000000u
#define SF_SEG11 0xB0000000u
#define SF_LOAD_ADDR(h, i) (SF_SEG10 + 0x100u * (h) + 32u * ((i) % 8u))
#define SF_ST_ADDR(h, i) (SF_SEG11 + 0x100u * (h) + 4u * ((i) % 8u))
#define SF_PAT(a) ((a) ^ 0x5EC0A5A5u)
/* Racing stores per iteration to segment 11 and to the firewall words. */
#define SF_BURST 4u
#define SF_ST_VAL(a) ((a) ^ 0x11C0FFEEu)

/* Firewall words: hart h's 16 words at SF_F(h), below the reset window; SF_COVER moves the
 * window base down to SF_F_BASE. */
#ifdef SF_BRINGUP_MIN
#define SF_F_BASE 0x00100D00u
#define SF_WIN_BASE 0xE00u
#define SF_WIN_SIZE 0x200u
#define SF_COVER_BASE 0xD00u
#define SF_COVER_SIZE 0x300u
#else
#define SF_F_BASE 0x0011B000u
#define SF_WIN_BASE 0x1C000u
#define SF_WIN_SIZE 0x4000u
#define SF_COVER_BASE 0x1B000u
#define SF_COVER_SIZE 0x5000u
#endif
#define SF_F(h, i) (SF_F_BASE + 0x40u * ((h) - 1u) + 4u * ((i) % 16u))
#define SF_F_VAL(h, i) (0xF0000000u | ((h) << 20) | (i))

/* Per-hart log in the DTCM (SF_LOG(h) + 4 * SF_LOG_*). */
#define SF_LOG(h) (0x00100000u + 0x100u * ((h) - 1u))
#define SF_LOG_ITERS 0u
#define SF_LOG_STABLE 1u   /* iterations inside one stable step */
#define SF_LOG_BAD 2u      /* stable iterations whose accesses did not follow the step */
#define SF_LOG_LOAD_F 3u   /* load access faults */
#define SF_LOG_STORE_F 4u  /* store access faults */
#define SF_LOG_OTHER 5u    /* other traps */
#define SF_LOG_FIRST 6u    /* first bad iteration: (step << 8) | bits (load, store, firewall) */
#define SF_LOG_STEPS 8u    /* 8 words: stable iterations per step */

/* Mailbox word of the epoch (IDSCP_MBOX_AUX(0)). */
#define SF_AUX_EPOCH 0u

#endif
