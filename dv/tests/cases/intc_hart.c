/* intc_hart.c: the part of the interrupt test common to every hart (intc_test.h), built into
 * the control-core firmware and the compute program. intc_hart_run(h) sets the hart's target
 * enables (its own sources) and threshold 0, enables its external, software and timer
 * interrupts and sleeps; the external phase ends with its first software interrupt; then it
 * sets its timer compare and sleeps until the timer interrupt; then it sleeps until its second
 * software interrupt (before that sleep it calls between(), when given: the control core sends
 * the second software interrupts from there). The trap handler claims and completes every
 * claimable source of the hart's target (acknowledging each one in the word of the source),
 * clears MSIP, and disarms the compare on a timer interrupt. Returns the hart's failure bits. */
#include "idscp_sw.h"
#include "idscp_drv.h"
#include "intc_test.h"

#define MIE_BITS ((1u << IDSCP_MIP_MEIP_BIT) | (1u << IDSCP_MIP_MSIP_BIT) | \
                  (1u << IDSCP_MIP_MTIP_BIT))
#define CMP_DISARMED 0xFFFFFFFFFFFFFFFFull

/* Per-hart state, indexed by hart id (the compute harts share one image). In .data: the
 * compute start-up code clears .bss on hart 1 while the other harts already run. */
#define HART_DATA __attribute__((section(".data")))
/* Claims of source s: written only by the target that claims s (its owner, or a foreign claim
 * that the handler flags anyway). */
static volatile unsigned claims[INTC_NUM_SOURCES] HART_DATA;
static volatile unsigned msi_count[INTC_NUM_TARGETS] HART_DATA;
static volatile unsigned mti_count[INTC_NUM_TARGETS] HART_DATA;
static volatile unsigned fails[INTC_NUM_TARGETS] HART_DATA;
static volatile unsigned long long timer_cmp[INTC_NUM_TARGETS] HART_DATA;

static void complete_delay(void) {
  volatile unsigned n;
  for (n = 0; n < INTC_COMPLETE_DELAY; n++) {
  }
}

void __attribute__((interrupt("machine"), aligned(4))) intc_trap(void) {
  unsigned h = idscp_hart_id();
  unsigned cause = IDSCP_CSR_READ(mcause);
  unsigned code = cause & IDSCP_MCAUSE_CODE_MASK;
  if (!(cause & IDSCP_MCAUSE_INTERRUPT_MASK)) {
    fails[h] = fails[h] | INTC_FAIL_CAUSE;
    for (;;) {
    }
  }
  if (code == IDSCP_MIP_MEIP_BIT) {
    unsigned c;
    while ((c = idscp_intc_claim(h)) & IDSCP_INTC_T_CLAIM_VALID_MASK) {
      unsigned s = c & IDSCP_INTC_T_CLAIM_SRC_MASK;
      unsigned n = claims[s] + 1u;
      claims[s] = n;
      if (INTC_OWNER(s) != h) fails[h] = fails[h] | INTC_FAIL_FOREIGN;
      IDSCP_REG32(INTC_ACK_BASE + 4u * s) = (h << INTC_ACK_TARGET_SHIFT) | n;
      idscp_fence();
      complete_delay();
      idscp_intc_complete(h, s);
    }
  } else if (code == IDSCP_MIP_MSIP_BIT) {
    idscp_timer_set_msip(h, 0);
    msi_count[h] = msi_count[h] + 1u;
    IDSCP_MBOX_AUX(h) = msi_count[h];
  } else if (code == IDSCP_MIP_MTIP_BIT) {
    unsigned long long now = idscp_timer_mtime();
    if (now < timer_cmp[h] || now >= timer_cmp[h] + INTC_TIMER_SLACK)
      fails[h] = fails[h] | INTC_FAIL_TIMER;
    idscp_timer_set_cmp(h, CMP_DISARMED);
    mti_count[h] = mti_count[h] + 1u;
  } else {
    fails[h] = fails[h] | INTC_FAIL_CAUSE;
  }
}

unsigned intc_hart_run(unsigned h, int (*between)(void)) {
  unsigned lo = 0;
  unsigned hi = 0;
  unsigned s;
  for (s = 0; s < INTC_NUM_SOURCES; s++) {
    if (INTC_OWNER(s) != h) continue;
    if (s < IDSCP_INTC_SOURCES_PER_WORD) lo |= 1u << s;
    else hi |= 1u << (s - IDSCP_INTC_SOURCES_PER_WORD);
  }
  IDSCP_CSR_WRITE(mtvec, (unsigned)intc_trap);
  idscp_intc_set_threshold(h, 0);
  idscp_intc_set_enables(h, lo, hi);
  IDSCP_CSR_WRITE(mie, MIE_BITS);
  idscp_irq_global_enable();
  IDSCP_MARK(h) = INTC_MARK_READY;
  while (msi_count[h] < INTC_MSI_END_EXT) idscp_wfi();
  /* Timer: the compare is written with interrupts off, so the handler sees timer_cmp. */
  idscp_irq_global_disable();
  timer_cmp[h] = idscp_timer_mtime() + INTC_TIMER_BASE + h * INTC_TIMER_STEP;
  idscp_timer_set_cmp(h, timer_cmp[h]);
  idscp_irq_global_enable();
  while (mti_count[h] == 0u) idscp_wfi();
  IDSCP_MARK(h) = INTC_MARK_TIMER_DONE;
  if (between && !between()) fails[h] = fails[h] | INTC_FAIL_ROUND;
  while (msi_count[h] < INTC_MSI_END) idscp_wfi();
  IDSCP_MARK(h) = INTC_MARK_DONE;
  return fails[h];
}
