/* emu_seq_cc.c: control-core firmware of the loss-free record clear test (top_emu_seq; no
 * compute hart runs; constants in emu_seq_test.h; expected values from doc/units/emu.rst,
 * Record sequence number, Clear and Stale-clear counter).
 * 1. Setup: the DTCM bank's record is cleared with the number read from B_STATUS; the firmware
 *    stores the uncorrectable word with two check bits flipped (DTCM bank 0 injection, two = 1)
 *    and the corrected word with one check bit flipped, then loads the corrected word: one
 *    corrected event of ERR_SRC_DTCM.
 * 2. Read: the firmware reads the record with the driver (idscp_emu_read: valid, corrected,
 *    DTCM; number n0) and signals the testbench, which reads the uncorrectable word through the
 *    AXI subordinate: an uncorrected event overwrites the record (overflow set, number changed)
 *    between the read and the clear.
 * 3. Clear: the firmware clears the record it read with the driver (idscp_emu_clear_rec, number
 *    n0): the clear is stale; the record stays valid, uncorrected, with overflow;
 *    EMU_STALE_CLEARS is one more. The firmware then reads and clears with the driver
 *    (idscp_emu_take: the uncorrected record, with overflow): the record is empty, the count
 *    unchanged. A clear that reads B_STATUS itself and clears with that number, as the driver's
 *    former idscp_emu_clear did, empties the record in step 3 and fails check 7.
 * The uncorrectable word is then stored clean. Returns 0 when every check held, else the number
 * of the failed check; the values read go to the mailbox (testbench report). */
#include "idscp_sw.h"
#include "idscp_drv.h"
#include "emu_seq_test.h"

/* server-main: ERR_SRC_DTCM maps to bank 1 (doc/units/emu.rst, Record banks). */
#define BANK IDSCP_EMU_BANK8_DTCM
#define MAX_POLLS 20000u
#define SEQ_SHIFT 16u
#define SEQ_MASK 0x00FF0000u
#define STALE_CLEARS 0x804u
#define ST_VALID 0x1u
#define ST_SEV_SHIFT 1u
#define ST_SEV_MASK 0x6u
#define ST_SRC_SHIFT 3u
#define ST_SRC_MASK 0xF8u
#define ST_OVERFLOW 0x800u
#define INJ_ARMED 0x1u
#define INJ_TWO 0x2u
#define INJ_BIT_A_SHIFT 2u
#define INJ_BIT_B_SHIFT 9u
/* Check bits of the (39,32) DTCM codeword: indices 32..38. */
#define CHECK_BIT(r) (32u + (r))

#define EMU_REG(off) IDSCP_REG32(IDSCP_EMU_BASE + (off))
#define STATUS EMU_REG(IDSCP_EMU_B_STATUS(BANK))
#define INJ_DTCM0 IDSCP_REG32(IDSCP_INJ_BASE + 4u * IDSCP_INJ_DTCM0)

static unsigned clear_with(unsigned status) {
  STATUS = (status & SEQ_MASK) | ST_VALID | ST_OVERFLOW;
  return STATUS;
}

static unsigned wait_status(unsigned sev) {
  unsigned n;
  unsigned s = 0;
  for (n = 0; n < MAX_POLLS; n++) {
    s = STATUS;
    if ((s & ST_VALID) && ((s & ST_SEV_MASK) >> ST_SEV_SHIFT) == sev) break;
  }
  return s;
}

static unsigned inj_wait_done(void) {
  unsigned n;
  for (n = 0; n < MAX_POLLS && (INJ_DTCM0 & INJ_ARMED); n++) {
  }
  return (INJ_DTCM0 & INJ_ARMED) == 0u;
}

int main(void) {
  volatile unsigned *ce = (volatile unsigned *)EMU_SEQ_WORD_CE;
  volatile unsigned *ue = (volatile unsigned *)EMU_SEQ_WORD_UE;
  idscp_err_record_t rec;
  idscp_err_record_t rec2;
  unsigned s0;
  unsigned s1;
  unsigned s2;
  unsigned stale0;
  unsigned stale1;
  unsigned n;
  unsigned v;

  IDSCP_MARK(0) = EMU_SEQ_PHASE_SETUP;
  IDSCP_MBOX_AUX(EMU_SEQ_AUX_GO) = 0;
  clear_with(STATUS);
  if (STATUS & (ST_VALID | ST_OVERFLOW)) return 1;
  stale0 = EMU_REG(STALE_CLEARS);
  IDSCP_MBOX_AUX(EMU_SEQ_AUX_STALE) = stale0;

  /* Uncorrectable word: two check bits flipped by the store. */
  INJ_DTCM0 = INJ_ARMED | INJ_TWO | (CHECK_BIT(1) << INJ_BIT_A_SHIFT) |
              (CHECK_BIT(4) << INJ_BIT_B_SHIFT);
  *ue = EMU_SEQ_VALUE_UE;
  if (!inj_wait_done()) return 2;
  /* Corrected word: one check bit flipped by the store, found by the load. */
  INJ_DTCM0 = INJ_ARMED | (CHECK_BIT(2) << INJ_BIT_A_SHIFT);
  *ce = EMU_SEQ_VALUE_CE;
  if (!inj_wait_done()) return 3;
  v = *ce;
  if (v != EMU_SEQ_VALUE_CE) return 4;
  *ce = EMU_SEQ_VALUE_CE;

  /* Read of the record, then the event of higher severity from the testbench. */
  (void)wait_status(IDSCP_SEV_CORRECTED);
  (void)idscp_emu_read(BANK, &rec);
  s0 = rec.status;
  IDSCP_MBOX_AUX(EMU_SEQ_AUX_SEQ0) = s0;
  if ((s0 & (ST_VALID | ST_SEV_MASK | ST_SRC_MASK | ST_OVERFLOW)) !=
      (ST_VALID | (IDSCP_SEV_CORRECTED << ST_SEV_SHIFT) | (IDSCP_ERR_SRC_DTCM << ST_SRC_SHIFT)))
    return 5;
  IDSCP_MARK(0) = EMU_SEQ_PHASE_READ;
  for (n = 0; IDSCP_MBOX_AUX(EMU_SEQ_AUX_GO) != EMU_SEQ_GO_MAGIC; n++) {
    if (n >= MAX_POLLS) return 6;
  }

  /* The driver's clear of the record read first carries its number: it is stale. */
  IDSCP_MARK(0) = EMU_SEQ_PHASE_CLEAR;
  idscp_emu_clear_rec(BANK, &rec);
  s1 = STATUS;
  stale1 = EMU_REG(STALE_CLEARS);
  IDSCP_MBOX_AUX(EMU_SEQ_AUX_SEQ1) = s1;
  IDSCP_MBOX_AUX(EMU_SEQ_AUX_STALE + 1u) = stale1;
  if ((s1 & (ST_VALID | ST_SEV_MASK | ST_SRC_MASK | ST_OVERFLOW)) !=
      (ST_VALID | (IDSCP_SEV_UNCORRECTED << ST_SEV_SHIFT) | (IDSCP_ERR_SRC_DTCM << ST_SRC_SHIFT) |
       ST_OVERFLOW))
    return 7;
  if ((s1 & SEQ_MASK) == (s0 & SEQ_MASK)) return 8;
  if (stale1 != stale0 + 1u) return 9;
  if (EMU_REG(IDSCP_EMU_B_ADDR(BANK)) != EMU_SEQ_WORD_UE) return 10;

  /* Read again and clear with the current number (driver): the record is empty, nothing
   * counted. */
  if (!idscp_emu_take(BANK, &rec2) || !rec2.overflow || rec2.status != s1) return 14;
  s2 = STATUS;
  IDSCP_MBOX_AUX(EMU_SEQ_AUX_END) = s2;
  if (s2 & (ST_VALID | ST_OVERFLOW)) return 11;
  if ((s2 & SEQ_MASK) == (s1 & SEQ_MASK)) return 12;
  v = EMU_REG(STALE_CLEARS);
  IDSCP_MBOX_AUX(EMU_SEQ_AUX_STALE + 2u) = v;
  if (v != stale1) return 13;

  *ue = EMU_SEQ_VALUE_UE;
  IDSCP_MARK(0) = EMU_SEQ_PHASE_END;
  return 0;
}
