/* buserr_cmp.c: compute harts of the store bus-error test (buserr_test.h, buserr_cc.c). Each hart
 * enables its store bus-error interrupt (mip bit 17). At each step the control core gives it, it
 * stores one word to its target (cacheable, then device), whose AXI write the testbench answers
 * with an error, and runs FENCE, which completes when the store is acknowledged. The store has
 * retired, so no trap is taken for it; the acknowledge error sets the hart's BUSERR bit, which
 * drives the interrupt (D-cache, interrupt-controller and integration chapters). The handler
 * checks the cause and the hart's BUSERR bit, clears the bit with a write of all ones (a compute
 * write clears only the writer's bit), reads BUSERR back until the bit is clear and waits until
 * mip bit 17 is low before returning. The hart marks the step when it has taken exactly one
 * interrupt for it. RESULT(h) = the CRC32 check value when every check held. */
#include "idscp_sw.h"
#include "idscp_drv.h"
#include "buserr_test.h"

#define MAX_HARTS 8u
#define MAX_POLLS 20000u
#define RESULT_FAIL_BASE 0xBAD00000u
#define CAUSE_BUS_ERR \
  (IDSCP_MCAUSE_INTERRUPT_MASK | (IDSCP_MIP_LOCAL_BASE + IDSCP_CMP_LOCAL_BUS_ERR))
#define MIE_BUS_ERR IDSCP_MIP_LOCAL(IDSCP_CMP_LOCAL_BUS_ERR)
#define BUSERR_REG IDSCP_REG(IDSCP_INTC_BASE, IDSCP_INTC_BUSERR)
/* Per-hart state in .data (crt0_cmp.S with CMP_HARTS keeps no .bss). */
#define HART_DATA __attribute__((section(".data")))

static volatile unsigned irqs[MAX_HARTS] HART_DATA;
static volatile unsigned fails[MAX_HARTS] HART_DATA;

void __attribute__((interrupt("machine"), aligned(4))) buserr_trap(void) {
  unsigned h = idscp_hart_id();
  unsigned n;
  if (IDSCP_CSR_READ(mcause) != CAUSE_BUS_ERR) {
    fails[h] = fails[h] | BUSERR_FAIL_CAUSE;
    for (;;) {
    }
  }
  if ((BUSERR_REG & (1u << h)) == 0u) fails[h] = fails[h] | BUSERR_FAIL_BIT;
  BUSERR_REG = 0xFFFFFFFFu;
  for (n = 0; n < MAX_POLLS && (BUSERR_REG & (1u << h)) != 0u; n++) {
  }
  for (n = 0; n < MAX_POLLS && (IDSCP_CSR_READ(mip) & MIE_BUS_ERR) != 0u; n++) {
  }
  if (n == MAX_POLLS) fails[h] = fails[h] | BUSERR_FAIL_CLEAR;
  irqs[h] = irqs[h] + 1u;
}

static void wait_go(unsigned h, unsigned step) {
  while (IDSCP_MBOX_AUX(h) != step) {
  }
}

/* One store answered with an error; 1 when exactly one interrupt followed. */
static int failing_store(unsigned h, unsigned addr, unsigned data) {
  unsigned before = irqs[h];
  unsigned n;
  *(volatile unsigned *)addr = data;
  idscp_fence();
  for (n = 0; n < MAX_POLLS && irqs[h] == before; n++) {
  }
  /* A second interrupt for the same store would come within this wait. */
  for (n = 0; n < 200u; n++) {
  }
  return irqs[h] == before + 1u;
}

int main(void) {
  unsigned h = idscp_hart_id();
  unsigned f;
  irqs[h] = 0;
  fails[h] = 0;
  IDSCP_CSR_WRITE(mtvec, (unsigned)buserr_trap);
  IDSCP_CSR_WRITE(mie, MIE_BUS_ERR);
  idscp_irq_global_enable();
  IDSCP_MARK(h) = BUSERR_MARK_READY;
  wait_go(h, BUSERR_GO_CACHED);
  if (!failing_store(h, BUSERR_CACHED_ADDR(h), BUSERR_STORE_DATA(h, 1u)))
    fails[h] = fails[h] | BUSERR_FAIL_CACHED_IRQ;
  IDSCP_MARK(h) = BUSERR_GO_CACHED;
  wait_go(h, BUSERR_GO_DEVICE);
  if (!failing_store(h, BUSERR_DEVICE_ADDR(h), BUSERR_STORE_DATA(h, 2u)))
    fails[h] = fails[h] | BUSERR_FAIL_DEVICE_IRQ;
  IDSCP_MARK(h) = BUSERR_GO_DEVICE;
  f = fails[h];
  IDSCP_MBOX_RESULT(h) = f ? (RESULT_FAIL_BASE | f) : IDSCP_CRC32_CHECK;
  IDSCP_MBOX_DONE(h) = IDSCP_DONE_MAGIC;
  return f != 0u;
}
