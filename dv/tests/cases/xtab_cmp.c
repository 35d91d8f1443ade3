/* xtab_cmp.c: compute harts of the timed-out ID table test (top_axi_xtab; xtab_test.h,
 * xtab_cc.c). Silent rounds (command 0; XTAB_ROUNDS of them, each from a start or restart of
 * the hart, so each in a new epoch): the hart loads from its silent D-cache line (a refill that
 * times out: the poisoned fill faults the load) and then from its silent device word (an
 * uncached load that times out and faults); the trap handler steps over each faulting load and
 * the hart reports its fault count after each. Each round's two IDs go into the timed-out ID
 * table, eight in all; the hart then waits. Work run (command 1, after the control core's
 * restart: a new epoch, so new IDs): the hart writes and reads back a buffer in the cacheable
 * segment (its requests are not blocked by the full table) and reports XTAB_RESULT(h). Passes
 * when both faults of every silent round were taken and the buffer read back. */
#include "idscp_sw.h"
#include "idscp_drv.h"
#include "xtab_test.h"

#define KEEP_ACROSS_RESTART __attribute__((section(".data")))
#define MCAUSE_LOAD_FAULT 5u
volatile unsigned faults[8] KEEP_ACROSS_RESTART = {0, 0, 0, 0, 0, 0, 0, 0};
volatile unsigned bad_traps[8] KEEP_ACROSS_RESTART = {0, 0, 0, 0, 0, 0, 0, 0};

void __attribute__((interrupt("machine"), aligned(4))) xtab_trap(void) {
  unsigned h = idscp_hart_id();
  unsigned mepc = IDSCP_CSR_READ(mepc);
  if (IDSCP_CSR_READ(mcause) == MCAUSE_LOAD_FAULT) faults[h] = faults[h] + 1u;
  else bad_traps[h] = bad_traps[h] + 1u;
  /* The faulting loads are 4-byte instructions (load32 below). */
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

int main(void) {
  unsigned h = idscp_hart_id();
  unsigned i;
  unsigned sum;
  volatile unsigned *buf = (volatile unsigned *)XTAB_WORK(h);
  IDSCP_CSR_WRITE(mtvec, (unsigned)xtab_trap);
  if (IDSCP_MBOX_AUX(XTAB_AUX_CMD) != XTAB_CMD_WORK) {
    (void)load32(XTAB_SILENT_LINE(h));
    IDSCP_MBOX_AUX(XTAB_AUX_HART(h)) = faults[h];
    (void)load32(XTAB_SILENT_DEV(h));
    IDSCP_MBOX_AUX(XTAB_AUX_HART(h)) = faults[h];
    for (;;) {
    }
  }
  for (i = 0; i < XTAB_WORK_WORDS; i++) buf[i] = (h << 24) + i;
  sum = 0;
  for (i = 0; i < XTAB_WORK_WORDS; i++) sum += (buf[i] == (h << 24) + i);
  IDSCP_MBOX_RESULT(h) = (sum == XTAB_WORK_WORDS) ? XTAB_RESULT(h) : sum;
  IDSCP_MBOX_DONE(h) = IDSCP_DONE_MAGIC;
  return (faults[h] != 2u * XTAB_ROUNDS) || (bad_traps[h] != 0u) || (sum != XTAB_WORK_WORDS);
}
