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

static inline unsigned seu_lcg(unsigned s) { return s * 1664525u + 1013904223u; }

#endif
