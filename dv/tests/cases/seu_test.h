/* seu_test.h: constants shared by the programs of the single-event-upset campaign (the
 * supervision firmware seu_cc.c and the compute program seu_crc.c) and its testbench
 * (dv/unit/top_seu/idscp_top_seu_test.sv holds the same numbers).
 * Log words of the firmware: the free top of the mailbox page (0x0010_08E0..0x0010_08FF). */
#ifndef SEU_TEST_H
#define SEU_TEST_H

#include "idscp_sw.h"

#define SEU_HARTS 0x1Eu /* compute harts 1..4 */
#define SEU_FIRST_HART 1u
#define SEU_LAST_HART 4u
#define SEU_CMP_ENTRY 0x80000000u

/* Log words written by the firmware. */
#define SEU_LOG(i) IDSCP_REG32(IDSCP_MBOX_BASE + 0xE0u + 4u * (i))
#define SEU_LOG_CC_CRC 0u       /* the control core's own CRC32 */
#define SEU_LOG_EMU_RECORDS 1u  /* EMU records read and cleared by the handler */
#define SEU_LOG_EMU_SOURCES 2u  /* bit s: a record of source s was read */
#define SEU_LOG_RESTARTS 3u     /* watchdog-triggered hart restarts */
#define SEU_LOG_RESTART_MASK 4u /* bit h: hart h was restarted */
#define SEU_LOG_OVERFLOWS 5u    /* records read with the overflow bit set */
#define SEU_LOG_GAVE_UP 6u      /* bit h: hart h abandoned (restart limit or restart error) */
#define SEU_LOG_VOTER 7u        /* STATUS.VOTER at the end */

/* Control core's own CRC32: over SEU_CC_BYTES bytes of a linear congruential sequence. */
#define SEU_CC_BYTES 64u
#define SEU_CC_SEED 0x2468ACE1u
/* Compute hart h: CRC32 of SEU_CMP_BYTES bytes from seed SEU_CMP_SEED + h * SEU_CMP_STEP. */
#define SEU_CMP_BYTES 32u
#define SEU_CMP_SEED 0x12345678u
#define SEU_CMP_STEP 0x9E3779B9u
/* Heartbeat of a compute hart every SEU_HB_BYTES bytes checksummed. */
#define SEU_HB_BYTES 16u

/* Sweep (doc/seu.rst, "Sweep"): after the workload every protected array is read through its
 * check. Mailbox words of the sweep (free in the SEU programs: 0x44..0x5F follow the control
 * core's verdict word, 0x60..0x7F are other tests' marker words): */
#define SEU_SWEEP_GO IDSCP_REG32(IDSCP_MBOX_BASE + 0x44u)     /* the workload is over */
#define SEU_SWEEP_STATUS IDSCP_REG32(IDSCP_MBOX_BASE + 0x48u) /* what the sweep completed */
#define SEU_SWEPT(h) IDSCP_REG32(IDSCP_MBOX_BASE + 0x60u + 4u * (h)) /* hart h swept */
#define SEU_SWEEP_MAGIC 0x5EE95EE9u
/* SEU_SWEEP_STATUS: bit h hart h swept its register file and the D-cache, SEU_SWEPT_IC the
 * I-cache check walk ended, SEU_SWEPT_TCM the control core read the TCM words. */
#define SEU_SWEPT_IC (1u << 8)
#define SEU_SWEPT_TCM (1u << 9)
/* Polls of the control core for the end of the compute sweeps and the I-cache check walk, after
 * its scrubber pass (one poll reads four mailbox words and IC_CTRL: some 40 cycles; the compute
 * sweeps and the walk end during the pass). */
#define SEU_SWEEP_POLLS 200u
/* Scrubber pass of the sweep (TCM chapter, Scrubber): the walk from its reset position, ITCM row
 * 0, over every ITCM row and the first SEU_SCRUB_DTCM_WORDS words of DTCM bank 0 (the firmware's
 * data, stack and mailbox page: link_cc.ld), at the walk's shortest interval. These are the TCM
 * words the campaign draws its upsets from (dv/seu/gen_seu_targets.py); DTCM bank 1, which the
 * walk reaches only after the whole of bank 0, holds nothing of the workload. */
#define SEU_SCRUB_INTERVAL 2u
#define SEU_SCRUB_DTCM_WORDS 1024u
#define SEU_SCRUB_END (IDSCP_DTCM_BASE + 4u * SEU_SCRUB_DTCM_WORDS)
/* D-cache sweep: every word from the program's start to its last data line plus
 * SEU_DC_SWEEP_TAIL bytes (a demand load of line L prefetches line L + 1 or L + 3). */
#define SEU_DC_SWEEP_TAIL 128u

static inline unsigned seu_lcg(unsigned s) { return s * 1664525u + 1013904223u; }

#endif
