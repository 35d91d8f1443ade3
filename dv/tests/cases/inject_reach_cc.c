/* inject_reach_cc.c: control-core firmware of the injection reach test (top_inject_reach; the
 * compute program emu_cmp on harts 1..4 from its normal entry, constants of emu_test.h; expected
 * values from doc/units/emu.rst, Registers (error injection block), and doc/units/icache.rst,
 * Parity and error events, Error injection). The 7-bit bit index reaches the I-cache data
 * codeword's parity bits: bit 64 (parity of bits [31:0]) and bit 65 (parity of bits [63:32]).
 * For each, the firmware arms INJ[InjIcData] with that index ([8:2]) and lets hart 1 run a code
 * line from cacheable external memory twice (the refill writes the flipped parity bit, the next
 * lookup finds it): the injection register clears itself (done), and the I-cache bank of the
 * EMU holds one corrected record of hart 1 with the line's address and the syndrome of that
 * half (bit 64: syndrome[1], bit 65: syndrome[2]). Bit 64 is taken on the data probe line,
 * bit 65 on the other probe line (each line is refilled once). Each record is cleared with its
 * sequence number. Returns 0 when every check held, else the number of the failed check. */
#include "idscp_sw.h"
#include "idscp_drv.h"
#include "emu_test.h"

#define MAX_POLLS 200000u
#define SEG8_VALUE (0x008u | IDSCP_SEG_CACHEABLE | IDSCP_SEG_CMP_ENABLE)
#define INJ_REG(k) IDSCP_REG32(IDSCP_INJ_BASE + 4u * (k))
#define INJ_ARMED 0x1u
#define INJ_BIT_A_SHIFT 2u
#define INJ_BIT_A_MASK 0x1FCu
#define BANK IDSCP_EMU_BANK8_IC
#define EMU_REG(off) IDSCP_REG32(IDSCP_EMU_BASE + (off))
#define ST_VALID 0x1u
#define ST_OVERFLOW 0x800u
#define ST_SEQ_MASK 0x00FF0000u
#define ST_RECORD_MASK 0x7FFu
#define LINE_MASK (~(EMU_LINE_BYTES - 1u))
#define IC_SYNDROME_MASK 0x7u

static unsigned record_status(unsigned hart) {
  return ST_VALID | (IDSCP_SEV_CORRECTED << IDSCP_EMU_B_STATUS_SEV_SHIFT) |
         (IDSCP_ERR_SRC_IC << IDSCP_EMU_B_STATUS_SRC_SHIFT) |
         (hart << IDSCP_EMU_B_STATUS_HART_SHIFT);
}

static int reach(unsigned bit, unsigned cmd, unsigned line, unsigned syndrome, int fail) {
  unsigned n;
  unsigned st;
  unsigned v = INJ_ARMED | (bit << INJ_BIT_A_SHIFT);
  INJ_REG(IDSCP_INJ_IC_DATA) = v;
  if (INJ_REG(IDSCP_INJ_IC_DATA) != v) return fail;
  IDSCP_MBOX_AUX(0) = cmd;
  for (n = 0; n < MAX_POLLS && IDSCP_MARK(EMU_CACHE_HART) != EMU_ACK(cmd); n++) {
  }
  if (IDSCP_MARK(EMU_CACHE_HART) != EMU_ACK(cmd)) return fail + 1;
  if (INJ_REG(IDSCP_INJ_IC_DATA) & INJ_ARMED) return fail + 2;
  if (((INJ_REG(IDSCP_INJ_IC_DATA) & INJ_BIT_A_MASK) >> INJ_BIT_A_SHIFT) != bit) return fail + 3;
  for (n = 0; n < MAX_POLLS && !(EMU_REG(IDSCP_EMU_B_STATUS(BANK)) & ST_VALID); n++) {
  }
  st = EMU_REG(IDSCP_EMU_B_STATUS(BANK));
  IDSCP_MBOX_AUX(4u + (bit - 64u)) = st;
  IDSCP_MBOX_AUX(6u + (bit - 64u)) = EMU_REG(IDSCP_EMU_B_SYNDROME(BANK));
  if ((st & ST_RECORD_MASK) != record_status(EMU_CACHE_HART)) return fail + 4;
  if ((EMU_REG(IDSCP_EMU_B_ADDR(BANK)) & LINE_MASK) != line) return fail + 5;
  if ((EMU_REG(IDSCP_EMU_B_SYNDROME(BANK)) & IC_SYNDROME_MASK) != syndrome) return fail + 6;
  EMU_REG(IDSCP_EMU_B_STATUS(BANK)) = (st & ST_SEQ_MASK) | ST_VALID | ST_OVERFLOW;
  if (EMU_REG(IDSCP_EMU_B_STATUS(BANK)) & (ST_VALID | ST_OVERFLOW)) return fail + 7;
  return 0;
}

int main(void) {
  int r;
  unsigned h;
  IDSCP_SEG(8) = SEG8_VALUE;
  if (IDSCP_SEG(8) != SEG8_VALUE) return 1;
  IDSCP_MBOX_AUX(0) = 0;
  for (h = EMU_FIRST_HART; h <= EMU_LAST_HART; h++) {
    IDSCP_MBOX_DONE(h) = 0;
    idscp_rc_set_restart_pc(h, EMU_CMP_ENTRY);
  }
  idscp_rc_set_run(EMU_HARTS);
  r = reach(64u, EMU_CMD_IC_DATA, EMU_EXT_IC_DATA_LINE, 0x2u, 10);
  if (r) return r;
  r = reach(65u, EMU_CMD_IC_TAG, EMU_EXT_IC_TAG_LINE, 0x4u, 20);
  if (r) return r;
  IDSCP_MBOX_AUX(0) = EMU_CMD_END;
  for (h = EMU_FIRST_HART; h <= EMU_LAST_HART; h++) {
    unsigned n;
    for (n = 0; n < MAX_POLLS && IDSCP_MBOX_DONE(h) != IDSCP_DONE_MAGIC; n++) {
    }
    if (IDSCP_MBOX_DONE(h) != IDSCP_DONE_MAGIC) return 30;
  }
  return 0;
}
