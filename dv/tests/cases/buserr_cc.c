/* buserr_cc.c: control-core firmware of the store bus-error test (buserr_test.h, buserr_cmp.c).
 * Part 1, its own posted register-bus stores answered with an error (control-core chapter): the
 * store retires, no trap is taken, the block does not write the register, and the error gives
 * one bus_err_o cycle, which sets INTC BUSERR bit 0 and drives local interrupt CcLocalBusErr
 * (mip bit 18) until software clears the bit. With interrupts off, each store of
 * BUSERR_CC_* (a word store each, then a byte store to a hole) is followed by FENCE and a read
 * of BUSERR: bit 0 must be set, mip bit 18 must rise, then a W1C of bit 0 clears BUSERR and the
 * line. With interrupts on, each store must give exactly one interrupt, whose handler checks
 * BUSERR bit 0 and clears it. PUSH past no transfer and SCRUB_COUNT must leave the context
 * queue idle (STATUS 0) and SCRUB_COUNT 0.
 * Part 2, the compute harts (all of CMP_HARTS), one after the other: maps segments 8 and 9, starts
 * the harts at BUSERR_CMP_ENTRY; for each hart and each of its two failing stores (cacheable:
 * SLVERR, device: DECERR) gives the step, waits for the hart's mark and checks the EMU record of
 * the AXI manager (source AXI, uncorrected, the hart, the store's address, the syndrome) and
 * clears it; BUSERR bit 0 and the control core's interrupt count must not change (each bit
 * drives its own hart's interrupt).
 * Returns 0 when every check held, else the number of the failed check. */
#include "idscp_sw.h"
#include "idscp_drv.h"
#include "buserr_test.h"

#ifndef CMP_HARTS
#error "CMP_HARTS (the started compute harts) is not defined"
#endif

#define MAX_POLLS 20000u
#define NUM_CC_STORES 6u
#define MIE_BUS_ERR IDSCP_MIP_LOCAL(IDSCP_CC_LOCAL_BUS_ERR)
#define CAUSE_BUS_ERR \
  (IDSCP_MCAUSE_INTERRUPT_MASK | (IDSCP_MIP_LOCAL_BASE + IDSCP_CC_LOCAL_BUS_ERR))
#define BUSERR_REG IDSCP_REG(IDSCP_INTC_BASE, IDSCP_INTC_BUSERR)
#define SEG8_VALUE (0x008u | IDSCP_SEG_CACHEABLE | IDSCP_SEG_CMP_ENABLE)
#define SEG9_VALUE (0x009u | IDSCP_SEG_DEVICE | IDSCP_SEG_CMP_ENABLE)
#if CMP_HARTS == 0x1Eu
#define EMU_BANK_AXI IDSCP_EMU_BANK8_AXI
#else
#define EMU_BANK_AXI IDSCP_EMU_BANK2_OTHER
#endif

static volatile unsigned irqs;
static volatile unsigned bad_traps;
static volatile unsigned irq_bit_missing;
static volatile unsigned irq_clear_stuck;

void __attribute__((interrupt("machine"), aligned(4))) buserr_cc_trap(void) {
  unsigned n;
  if (IDSCP_CSR_READ(mcause) != CAUSE_BUS_ERR) {
    /* No other trap is expected: count it and skip the instruction (16 or 32 bits). */
    unsigned epc = IDSCP_CSR_READ(mepc);
    unsigned short half = *(volatile unsigned short *)epc;
    IDSCP_CSR_WRITE(mepc, epc + (((half & 3u) == 3u) ? 4u : 2u));
    bad_traps = bad_traps + 1u;
    return;
  }
  if ((BUSERR_REG & 1u) == 0u) irq_bit_missing = irq_bit_missing + 1u;
  BUSERR_REG = 1u;
  for (n = 0; n < MAX_POLLS && (BUSERR_REG & 1u) != 0u; n++) {
  }
  for (n = 0; n < MAX_POLLS && (IDSCP_CSR_READ(mip) & MIE_BUS_ERR) != 0u; n++) {
  }
  if (n == MAX_POLLS) irq_clear_stuck = irq_clear_stuck + 1u;
  irqs = irqs + 1u;
}

/* Store k of part 1 (posted, answered with an error). */
static void cc_store(unsigned k) {
  switch (k) {
    case 0: IDSCP_REG32(BUSERR_CC_CTQ_PUSH) = 0x11111111u; break;
    case 1: IDSCP_REG32(BUSERR_CC_SCRUB_COUNT) = 0x22222222u; break;
    case 2: IDSCP_REG32(BUSERR_CC_EMU_HOLE) = 0x33333333u; break;
    case 3: IDSCP_REG32(BUSERR_CC_SHARED_HOLE) = 0x44444444u; break;
    case 4: IDSCP_REG32(BUSERR_CC_PRIVATE_HOLE) = 0x55555555u; break;
    default: *(volatile unsigned char *)(BUSERR_CC_SHARED_HOLE + 1u) = 0x66u; break;
  }
}

static int wait_mip(unsigned want) {
  unsigned n;
  for (n = 0; n < MAX_POLLS; n++) {
    if (((IDSCP_CSR_READ(mip) & MIE_BUS_ERR) != 0u) == want) return 1;
  }
  return 0;
}

/* Part 1 with interrupts off: BUSERR and mip by polling. */
static int cc_polled(unsigned k) {
  cc_store(k);
  idscp_fence();
  if ((BUSERR_REG & 1u) == 0u) return 0;
  if (!wait_mip(1u)) return 0;
  BUSERR_REG = 1u;
  if ((BUSERR_REG & 1u) != 0u) return 0;
  return wait_mip(0u);
}

/* Part 1 with interrupts on: exactly one interrupt per store. */
static int cc_interrupt(unsigned k) {
  unsigned before = irqs;
  unsigned n;
  cc_store(k);
  idscp_fence();
  for (n = 0; n < MAX_POLLS && irqs == before; n++) {
  }
  for (n = 0; n < 200u; n++) {
  }
  return irqs == before + 1u;
}

static int wait_mark(unsigned h, unsigned mark) {
  unsigned n;
  for (n = 0; n < 10u * MAX_POLLS; n++) {
    if (IDSCP_MARK(h) == mark) return 1;
  }
  return 0;
}

static int expect_record(unsigned h, unsigned addr, unsigned cause) {
  idscp_err_record_t rec;
  unsigned want = IDSCP_EMU_B_STATUS_VALID_MASK |
                  (IDSCP_SEV_UNCORRECTED << IDSCP_EMU_B_STATUS_SEV_SHIFT) |
                  (IDSCP_ERR_SRC_AXI << IDSCP_EMU_B_STATUS_SRC_SHIFT) |
                  (h << IDSCP_EMU_B_STATUS_HART_SHIFT);
  unsigned n;
  for (n = 0; n < MAX_POLLS && !idscp_emu_read(EMU_BANK_AXI, &rec); n++) {
  }
  idscp_emu_clear_rec(EMU_BANK_AXI, &rec);
  return (rec.status & ~IDSCP_EMU_B_STATUS_SEQ_MASK) == want && rec.addr == addr &&
         rec.syndrome == (cause | BUSERR_SYN_WRITE | BUSERR_SYN_SRC_SB);
}

static int cmp_step(unsigned h, unsigned step, unsigned addr, unsigned cause) {
  unsigned before = irqs;
  IDSCP_MBOX_AUX(h) = step;
  if (!wait_mark(h, step)) return 0;
  if (!expect_record(h, addr, cause)) return 0;
  return irqs == before && (BUSERR_REG & 1u) == 0u;
}

int main(void) {
  idscp_err_record_t rec;
  unsigned k;
  unsigned h;
  IDSCP_CSR_WRITE(mtvec, (unsigned)buserr_cc_trap);
  IDSCP_CSR_WRITE(mie, MIE_BUS_ERR);
  BUSERR_REG = 0xFFFFFFFFu;

  /* Part 1: polled, then with the interrupt. */
  for (k = 0; k < NUM_CC_STORES; k++) {
    if (!cc_polled(k)) return (int)(1u + k);
  }
  if (irqs != 0u || bad_traps != 0u) return 10;
  idscp_irq_global_enable();
  for (k = 0; k < NUM_CC_STORES; k++) {
    if (!cc_interrupt(k)) return (int)(11u + k);
  }
  if (bad_traps != 0u || irq_bit_missing != 0u || irq_clear_stuck != 0u) return 20;
  if (idscp_ctq_status() != 0u) return 21;
  if (IDSCP_REG32(BUSERR_CC_SCRUB_COUNT) != 0u) return 22;

  /* Part 2: the compute harts. */
  IDSCP_SEG(8) = SEG8_VALUE;
  IDSCP_SEG(9) = SEG9_VALUE;
  if (IDSCP_SEG(8) != SEG8_VALUE || IDSCP_SEG(9) != SEG9_VALUE) return 23;
  (void)idscp_emu_take(EMU_BANK_AXI, &rec);
  for (h = 1; h < 8u; h++) {
    if (((CMP_HARTS >> h) & 1u) == 0u) continue;
    IDSCP_MBOX_DONE(h) = 0;
    IDSCP_MBOX_RESULT(h) = 0;
    IDSCP_MBOX_EXIT(h) = 0;
    IDSCP_MBOX_AUX(h) = 0;
    IDSCP_MARK(h) = 0;
    idscp_rc_set_restart_pc(h, BUSERR_CMP_ENTRY);
  }
  idscp_rc_set_run(CMP_HARTS);
  for (h = 1; h < 8u; h++) {
    if (((CMP_HARTS >> h) & 1u) == 0u) continue;
    if (!wait_mark(h, BUSERR_MARK_READY)) return 30;
    if (!cmp_step(h, BUSERR_GO_CACHED, BUSERR_CACHED_ADDR(h), BUSERR_SYN_SLVERR)) return 31;
    if (!cmp_step(h, BUSERR_GO_DEVICE, BUSERR_DEVICE_ADDR(h), BUSERR_SYN_DECERR)) return 32;
  }
  if (bad_traps != 0u) return 33;
  return 0;
}
