/* idscp_sw.h: fixed addresses shared by the test programs of the top-level tests.
 * Register blocks come from the register header of the software deliverable (sw/idscp_regs.h);
 * this file adds the accessors the programs use and the mailbox page of the tests.
 * The mailbox page sits in the DTCM below the control core's private window of both shipped
 * configurations (bring-up: 4 KB DTCM, private window from offset 0xE00). The testbench package
 * idscp_top_tb_pkg holds the same numbers. */
#ifndef IDSCP_SW_H
#define IDSCP_SW_H

#include "idscp_regs.h"

#define IDSCP_REG32(a) IDSCP_MMIO32(a)

/* Address map. */
#define IDSCP_PRIV_BASE IDSCP_PRIV_REG_BASE
#define IDSCP_RUNCTL_BASE IDSCP_RC_BASE
#define IDSCP_SEGMENT_BASE IDSCP_SEG_BASE

/* Run controller. */
#define IDSCP_RC_RUN_REG IDSCP_REG32(IDSCP_RC_BASE + IDSCP_RC_RUN)
#define IDSCP_RC_RESTART_PC_REG(h) IDSCP_REG32(IDSCP_RC_BASE + IDSCP_RC_RESTART_PC(h))

/* Segment table entries. */
#define IDSCP_SEG(i) IDSCP_REG32(IDSCP_SEG_BASE + IDSCP_SEG_ENTRY(i))
#define IDSCP_SEG_CACHEABLE IDSCP_SEG_ENTRY_CACHEABLE_MASK
#define IDSCP_SEG_DEVICE IDSCP_SEG_ENTRY_DEVICE_MASK
#define IDSCP_SEG_CMP_ENABLE IDSCP_SEG_ENTRY_CMP_ENABLE_MASK

/* Mailbox page: per compute hart h (1..7) a result word and a done word; the control core's
 * verdict; per-hart measurement markers; the tohost/fromhost pair of the instruction-set
 * simulator's host interface; per-hart exit words (the verdicts of programs built for several
 * harts, see crt0_cmp.S) and auxiliary result words (checked by the testbench). */
#define IDSCP_MBOX_BASE 0x00100800u
#define IDSCP_MBOX_RESULT(h) IDSCP_REG32(IDSCP_MBOX_BASE + 0x00u + 4u * (h))
#define IDSCP_MBOX_DONE(h) IDSCP_REG32(IDSCP_MBOX_BASE + 0x20u + 4u * (h))
#define IDSCP_CC_STATUS IDSCP_REG32(IDSCP_MBOX_BASE + 0x40u)
#define IDSCP_MARK(h) IDSCP_REG32(IDSCP_MBOX_BASE + 0x60u + 4u * (h))
#define IDSCP_MBOX_EXIT(h) IDSCP_REG32(IDSCP_MBOX_BASE + 0xA0u + 4u * (h))
#define IDSCP_MBOX_AUX(h) IDSCP_REG32(IDSCP_MBOX_BASE + 0xC0u + 4u * (h))
#define IDSCP_DONE_MAGIC 0xD0E5D0E5u

/* CRC32 (IEEE 802.3, reflected) check value of the ASCII string "123456789". */
#define IDSCP_CRC32_CHECK 0xCBF43926u

#endif
