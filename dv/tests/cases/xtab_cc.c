/* xtab_cc.c: control-core firmware of the timed-out ID table test (top_axi_xtab; xtab_test.h,
 * xtab_cmp.c; expected values from doc/units/axi.rst, Response timeout and Errors, and
 * doc/units/emu.rst). Response time-out XTAB_TIMEOUT cycles.
 * 1. The compute harts run XTAB_ROUNDS silent rounds (server-main: harts 1..4, one round;
 *    bring-up: harts 1 and 2, two rounds, the second after a restart of both, so in a new
 *    epoch): eight IDs time out against silent subordinates; after each round but the last
 *    XTAB reads two entries per hart and round, not full; then 8 entries, full, no held slot.
 * 2. The control core loads from its silent device word: the ninth time-out finds the table
 *    full, holds its slot and raises the fatal event (cause 5, the ID); the load faults (the
 *    trap handler steps over it). XTAB reads 8 entries, full, one held slot; the AXI bank of the
 *    EMU holds the fatal record with the control core's ID and the address.
 * 3. The harts are restarted (new epoch, new IDs) and do their work in the cacheable segment:
 *    requests whose IDs are not blocked keep flowing.
 * 4. The testbench resets the silent paths (marker, go word); the firmware retires the table:
 *    XTAB reads 0; a control-core load with the retired ID is served. The fatal record is read
 *    and cleared with its sequence number.
 * Returns 0 when every check held, else the number of the failed check; the XTAB values go to
 * the mailbox. */
#include "idscp_sw.h"
#include "idscp_drv.h"
#include "xtab_test.h"

#define MAX_POLLS 200000u
#define SEG8_VALUE (0x008u | IDSCP_SEG_CACHEABLE | IDSCP_SEG_CMP_ENABLE)
#define SEG9_VALUE (0x009u | IDSCP_SEG_DEVICE | IDSCP_SEG_CMP_ENABLE)
#define XTAB_REG IDSCP_REG32(IDSCP_SEG_BASE + 0x104u)
#define XTAB_N(v) ((v) & 0x1Fu)
#define XTAB_FULL(v) (((v) >> 8) & 1u)
#define XTAB_HELD(v) (((v) >> 16) & 0x1Fu)
#define MCAUSE_LOAD_FAULT 5u
/* Record bank of the AXI manager's events (register chapter, bank of each error source). */
#ifdef XTAB_BRINGUP_MIN
#define BANK_AXI IDSCP_EMU_BANK2_OTHER
#else
#define BANK_AXI IDSCP_EMU_BANK8_AXI
#endif
#define EMU_REG(off) IDSCP_REG32(IDSCP_EMU_BASE + (off))
#define ST_VALID 0x1u
#define ST_SEV_SHIFT 1u
#define ST_SEV_MASK 0x6u
#define ST_SRC_SHIFT 3u
#define ST_SRC_MASK 0xF8u
#define ST_HART_MASK 0x700u
#define ST_OVERFLOW 0x800u
#define ST_SEQ_MASK 0x00FF0000u
#define SYN_CAUSE_MASK 0x7u
#define SYN_WRITE 0x8u
#define SYN_SRC_SHIFT 4u
#define SYN_SRC_MASK 0x70u
#define CAUSE_TABLE_FULL 5u
#define SRC_CC_D 1u

static volatile unsigned cc_faults;
static volatile unsigned cc_bad_traps;

void __attribute__((interrupt("machine"), aligned(4))) xtab_cc_trap(void) {
  unsigned mepc = IDSCP_CSR_READ(mepc);
  if (IDSCP_CSR_READ(mcause) == MCAUSE_LOAD_FAULT) cc_faults = cc_faults + 1u;
  else cc_bad_traps = cc_bad_traps + 1u;
  IDSCP_CSR_WRITE(mepc, mepc + 4u);
}

static unsigned load32(unsigned addr) {
  unsigned v;
  __asm__ volatile(".option push\n.option norvc\nlw %0, 0(%1)\n.option pop"
                   : "=r"(v)
                   : "r"(addr)
                   : "memory");
  return v;
}

static unsigned harts_at(unsigned step) {
  unsigned h;
  for (h = 1; h <= XTAB_NUM_HARTS; h++) {
    if (IDSCP_MBOX_AUX(XTAB_AUX_HART(h)) != step) return 0u;
  }
  return 1u;
}

/* Waits until XTAB reads want entries; returns the value read, or ~0 after MAX_POLLS. */
static unsigned xtab_wait(unsigned want) {
  unsigned n;
  unsigned v;
  for (n = 0; XTAB_N(v = XTAB_REG) != want; n++) {
    if (n >= MAX_POLLS) return ~0u;
  }
  return v;
}

int main(void) {
  unsigned n;
  unsigned v;
  unsigned st;
  unsigned syn;
  IDSCP_CSR_WRITE(mtvec, (unsigned)xtab_cc_trap);
  IDSCP_SEG(8) = SEG8_VALUE;
  IDSCP_SEG(9) = SEG9_VALUE;
  if (IDSCP_SEG(8) != SEG8_VALUE || IDSCP_SEG(9) != SEG9_VALUE) return 1;
  IDSCP_REG32(IDSCP_SEG_BASE + IDSCP_SEG_TIMEOUT) = XTAB_TIMEOUT;
  if (XTAB_REG != 0u) return 2;
  IDSCP_MBOX_AUX(XTAB_AUX_CMD) = 0;
  IDSCP_MBOX_AUX(XTAB_AUX_GO) = 0;
  for (n = 1; n <= XTAB_NUM_HARTS; n++) IDSCP_MBOX_AUX(XTAB_AUX_HART(n)) = 0;

  /* 1. Eight time-outs of the harts fill the table, two per hart and round. */
  IDSCP_MARK(0) = XTAB_PHASE_SILENT;
  for (n = 1; n <= XTAB_NUM_HARTS; n++) idscp_rc_set_restart_pc(n, XTAB_ENTRY);
  idscp_rc_set_run(XTAB_HARTS);
  for (unsigned r = 1; r <= XTAB_ROUNDS; r++) {
    if (r > 1u && !idscp_rc_restart_harts(XTAB_HARTS, XTAB_ENTRY, MAX_POLLS)) return 17;
    for (n = 0; !harts_at(2u * r); n++) {
      if (n >= MAX_POLLS) return 3;
    }
    v = xtab_wait(2u * XTAB_NUM_HARTS * r);
    if (v == ~0u) return 4;
    if (r < XTAB_ROUNDS && (XTAB_FULL(v) || XTAB_HELD(v) != 0u)) return 18;
  }
  IDSCP_MBOX_AUX(XTAB_AUX_FULL) = v;
  if (!XTAB_FULL(v) || XTAB_HELD(v) != 0u) return 5;

  /* 2. The ninth time-out: fatal event, held slot, the load faults. */
  IDSCP_MARK(0) = XTAB_PHASE_FULL;
  (void)load32(XTAB_SILENT_CC);
  if (cc_faults != 1u || cc_bad_traps != 0u) return 6;
  v = XTAB_REG;
  IDSCP_MBOX_AUX(XTAB_AUX_HELD) = v;
  if (XTAB_N(v) != 8u || !XTAB_FULL(v) || XTAB_HELD(v) != 1u) return 7;
  st = EMU_REG(IDSCP_EMU_B_STATUS(BANK_AXI));
  syn = EMU_REG(IDSCP_EMU_B_SYNDROME(BANK_AXI));
  if ((st & (ST_VALID | ST_SEV_MASK | ST_SRC_MASK | ST_HART_MASK)) !=
      (ST_VALID | (IDSCP_SEV_FATAL << ST_SEV_SHIFT) | (IDSCP_ERR_SRC_AXI << ST_SRC_SHIFT)))
    return 8;
  if ((syn & SYN_CAUSE_MASK) != CAUSE_TABLE_FULL || (syn & SYN_WRITE) != 0u ||
      ((syn & SYN_SRC_MASK) >> SYN_SRC_SHIFT) != SRC_CC_D)
    return 9;
  if (EMU_REG(IDSCP_EMU_B_ADDR(BANK_AXI)) != XTAB_SILENT_CC) return 10;

  /* 3. New IDs keep flowing: the harts' second run. */
  IDSCP_MARK(0) = XTAB_PHASE_WORK;
  IDSCP_MBOX_AUX(XTAB_AUX_CMD) = XTAB_CMD_WORK;
  if (!idscp_rc_restart_harts(XTAB_HARTS, XTAB_ENTRY, MAX_POLLS)) return 11;
  for (n = 1; n <= XTAB_NUM_HARTS; n++) {
    unsigned k;
    for (k = 0; IDSCP_MBOX_RESULT(n) != XTAB_RESULT(n); k++) {
      if (k >= MAX_POLLS) return 12;
    }
  }

  /* 4. The SoC resets the silent paths; the firmware retires the table. */
  IDSCP_MARK(0) = XTAB_PHASE_RETIRE_REQ;
  for (n = 0; IDSCP_MBOX_AUX(XTAB_AUX_GO) != XTAB_GO_MAGIC; n++) {
    if (n >= MAX_POLLS) return 13;
  }
  /* The retire takes effect at the edge that ends the cycle after the write's acceptance; a read
   * accepted in that cycle still sees the table. */
  XTAB_REG = 1u;
  for (n = 0; (v = XTAB_REG) != 0u; n++) {
    if (n >= 2u) return 14;
  }
  IDSCP_MARK(0) = XTAB_PHASE_RETIRED;
  (void)load32(XTAB_NORMAL_CC);
  if (cc_faults != 1u || cc_bad_traps != 0u) return 15;
  /* Read and clear the fatal record with its sequence number. */
  st = EMU_REG(IDSCP_EMU_B_STATUS(BANK_AXI));
  EMU_REG(IDSCP_EMU_B_STATUS(BANK_AXI)) = (st & ST_SEQ_MASK) | ST_VALID | ST_OVERFLOW;
  if (EMU_REG(IDSCP_EMU_B_STATUS(BANK_AXI)) & (ST_VALID | ST_OVERFLOW)) return 16;
  IDSCP_MARK(0) = XTAB_PHASE_END;
  return 0;
}
