/* emu_banks_cc.c: control-core firmware of the EMU bank test (top_emu_banks; emu_banks_test.h,
 * emu_banks_cmp.c): the corrected-event counters and threshold interrupts of every record bank,
 * with events of several sources arriving in the same cycle. B_CTRL of every bank holds only the
 * threshold interrupt enable. The handler (mip bit 16) reads SUMMARY and, for every bank whose
 * threshold flag is set, counts the interrupt, writes the count to 0 and, for a threshold of
 * 0xFFFF, sets the threshold to EB_T_TRAFFIC; it repeats until SUMMARY shows no flag.
 * 1. Count writes (every bank): threshold EB_T_WRITE, count EB_T_WRITE - 1 (no flag), then
 *    count EB_T_WRITE: one threshold interrupt of the bank.
 * 2. Traffic: the D-cache prefetcher off (DC_CTRL), the words of emu_banks_test.h stored with a
 *    check bit flipped (ITCM, DTCM bank 0, DTCM bank 1 injection registers) and the D-cache data
 *    injection armed for hart 2's fill; thresholds EB_T_TRAFFIC, the busiest bank (DTCM:
 *    server-main bank 1, bring-up bank 0) from EB_SAT_START with threshold 0xFFFF. Harts 1 and 2
 *    and this core load their words while the testbench reads EB_D1_WORD in FIXED bursts: ITCM,
 *    both DTCM banks and the D-cache report corrected events, often in the same cycle (server-main:
 *    banks 0, 1 and 3, bank 1 from two ports; bring-up: all into bank 0).
 * 3. Drain: the handler has served every flag (SUMMARY shows none), every bank's threshold 0,
 *    then B_CTRL 0; the interrupt counts go to the mailbox.
 * Returns 0 when every check held (every bank interrupted in phase 1, every bank with a source
 * again in phase 2, every load right, no other trap), else the number of the failed check. */
#include "idscp_sw.h"
#include "idscp_drv.h"
#include "emu_banks_test.h"

#define MAX_POLLS 200000u
#define MIP_EMU IDSCP_MIP_LOCAL(IDSCP_CC_LOCAL_EMU)
#define THR_FLAGS(s) (((s) >> IDSCP_EMU_SUMMARY_THRESH_SHIFT) & ((1u << EB_BANKS) - 1u))
#define DC_CTRL_REG IDSCP_REG(IDSCP_STATUS_BASE, IDSCP_STATUS_DC_CTRL)
#ifdef EB_BRINGUP_MIN
#define EB_SAT_BANK 0u
#define EB_TRAFFIC_BANKS 0x1u
#else
#define EB_SAT_BANK 1u
#define EB_TRAFFIC_BANKS 0xBu /* ITCM, DTCM, D-cache */
#endif

static volatile unsigned irq_n[EB_BANKS];
static volatile unsigned bad_trap;

void __attribute__((interrupt("machine"), aligned(4))) banks_trap(void) {
  unsigned cause = IDSCP_CSR_READ(mcause);
  unsigned flags;
  if (cause != (IDSCP_MCAUSE_INTERRUPT_MASK | (IDSCP_MIP_LOCAL_BASE + IDSCP_CC_LOCAL_EMU))) {
    bad_trap = cause | 1u;
    if (cause & IDSCP_MCAUSE_INTERRUPT_MASK) {
      IDSCP_CSR_WRITE(mie, 0u);
    } else {
      unsigned epc = IDSCP_CSR_READ(mepc);
      unsigned short half = *(volatile unsigned short *)epc;
      IDSCP_CSR_WRITE(mepc, epc + (((half & 3u) == 3u) ? 4u : 2u));
    }
    return;
  }
  while ((flags = THR_FLAGS(idscp_emu_summary())) != 0u) {
    for (unsigned b = 0; b < EB_BANKS; b++) {
      if (!((flags >> b) & 1u)) continue;
      irq_n[b] = irq_n[b] + 1u;
      idscp_emu_set_ce_count(b, 0u);
      if (IDSCP_REG(IDSCP_EMU_BASE, IDSCP_EMU_B_CE_THRESH(b)) == EB_COUNT_MAX)
        idscp_emu_set_threshold(b, EB_T_TRAFFIC);
      /* The flag falls two cycles after the count write: one interrupt counted per rise. */
      for (unsigned i = 0; i < 64u && ((THR_FLAGS(idscp_emu_summary()) >> b) & 1u); i++) {
      }
    }
  }
}

static void word_store(unsigned addr, unsigned v) {
  __asm__ volatile("sw %0, 0(%1)" : : "r"(v), "r"(addr) : "memory");
}

static unsigned word_load(unsigned addr) {
  unsigned v;
  __asm__ volatile("lw %0, 0(%1)" : "=r"(v) : "r"(addr) : "memory");
  return v;
}

/* Stores v to addr with the injection of array k armed: the word keeps a single-bit error. */
static int store_flipped(unsigned k, unsigned addr, unsigned v) {
  idscp_inj_arm(k, EB_CHECK_BIT);
  word_store(addr, v);
  idscp_fence();
  for (unsigned i = 0; i < MAX_POLLS && idscp_inj_armed(k); i++) {
  }
  return !idscp_inj_armed(k);
}

static int wait_irq(unsigned b, unsigned want) {
  for (unsigned i = 0; i < MAX_POLLS && irq_n[b] < want; i++) {
  }
  return irq_n[b] == want;
}

static int run_phases(void) {
  /* 1. Count writes reach the threshold of every bank. */
  IDSCP_MARK(0) = EB_PHASE_WRITES;
  for (unsigned b = 0; b < EB_BANKS; b++) {
    idscp_emu_set_threshold(b, EB_T_WRITE);
    idscp_emu_set_ce_count(b, EB_T_WRITE - 1u);
    for (unsigned i = 0; i < 8u; i++) {
      if (THR_FLAGS(idscp_emu_summary()) != 0u) return 10;
    }
    if (irq_n[b] != 0u) return 11;
    idscp_emu_set_ce_count(b, EB_T_WRITE);
    if (!wait_irq(b, 1u)) return 12;
    if (idscp_emu_ce_count(b) != 0u) return 13;
  }
  /* 2. Traffic. */
  DC_CTRL_REG = IDSCP_STATUS_DC_CTRL_ENABLE_MASK;
  if (!store_flipped(IDSCP_INJ_ITCM, EB_ITCM_WORD, EB_VALUE(0u))) return 20;
  if (!store_flipped(IDSCP_INJ_DTCM0, EB_D0_WORD, EB_VALUE(1u))) return 21;
  if (!store_flipped(IDSCP_INJ_DTCM1, EB_D1_WORD, EB_VALUE(2u))) return 22;
  idscp_inj_arm(IDSCP_INJ_DC_DATA, EB_CHECK_BIT);
  for (unsigned b = 0; b < EB_BANKS; b++) {
    if ((EB_TRAFFIC_BANKS >> b) & 1u) {
      idscp_emu_set_threshold(b, EB_T_TRAFFIC);
      idscp_emu_set_ce_count(b, 0u);
    }
  }
  /* Threshold first: the count written under the traffic threshold would raise the flag. */
  idscp_emu_set_threshold(EB_SAT_BANK, EB_COUNT_MAX);
  idscp_emu_set_ce_count(EB_SAT_BANK, EB_SAT_START);
  IDSCP_MARK(0) = EB_PHASE_TRAFFIC;
  IDSCP_MBOX_AUX(EB_AUX_GO) = EB_GO_MAGIC;
  for (unsigned i = 0; i < EB_CC_LOADS; i++) {
    if (word_load(EB_ITCM_WORD) != EB_VALUE(0u)) return 23;
  }
  for (unsigned i = 0; IDSCP_MBOX_AUX(EB_AUX_HART(1)) != 1u || IDSCP_MBOX_AUX(EB_AUX_HART(2)) != 1u;
       i++) {
    if (i >= MAX_POLLS) return 24;
  }
  for (unsigned i = 0; IDSCP_MBOX_AUX(EB_AUX_BENCH) != EB_BENCH_MAGIC; i++) {
    if (i >= MAX_POLLS) return 25;
  }
  if (idscp_inj_armed(IDSCP_INJ_DC_DATA)) return 26;
  /* 3. Drain: the sources have stopped; once the handler has served every flag, threshold 0
   * (off) keeps every flag low, then the interrupt enables go. */
  IDSCP_MARK(0) = EB_PHASE_DRAIN;
  for (unsigned i = 0; THR_FLAGS(idscp_emu_summary()) != 0u; i++) {
    if (i >= MAX_POLLS) return 27;
  }
  for (unsigned b = 0; b < EB_BANKS; b++) idscp_emu_set_threshold(b, 0u);
  for (unsigned b = 0; b < EB_BANKS; b++) idscp_emu_set_ctrl(b, 0u);
  for (unsigned b = 0; b < EB_BANKS; b++) {
    if (((EB_TRAFFIC_BANKS >> b) & 1u) && irq_n[b] < 2u) return 30 + b;
  }
  return 0;
}

int main(void) {
  int r;
  for (unsigned k = 0; k < 16u; k++) IDSCP_MBOX_AUX(k) = 0;
  for (unsigned b = 0; b < EB_BANKS; b++) {
    idscp_emu_set_ctrl(b, IDSCP_EMU_B_CTRL_THR_IE_MASK);
    idscp_emu_set_threshold(b, 0u);
    idscp_emu_set_ce_count(b, 0u);
  }
  IDSCP_RC_RESTART_PC_REG(1) = 0x80000000u;
  IDSCP_RC_RESTART_PC_REG(2) = 0x80000000u;
  IDSCP_SEG(8) = 0x008u | IDSCP_SEG_CACHEABLE | IDSCP_SEG_CMP_ENABLE;
  IDSCP_SEG(9) = 0x009u | IDSCP_SEG_DEVICE | IDSCP_SEG_CMP_ENABLE;
  IDSCP_RC_RUN_REG = 0x6u;
  IDSCP_CSR_WRITE(mtvec, (unsigned)banks_trap);
  IDSCP_CSR_WRITE(mie, MIP_EMU);
  idscp_irq_global_enable();
  r = run_phases();
  idscp_irq_global_disable();
  if (r == 0 && bad_trap != 0u) r = 90;
  for (unsigned b = 0; b < EB_BANKS; b++) IDSCP_MBOX_AUX(EB_AUX_IRQ(b)) = irq_n[b];
  IDSCP_MARK(0) = EB_PHASE_END;
  return r;
}
