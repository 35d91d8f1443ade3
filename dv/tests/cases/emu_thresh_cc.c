/* emu_thresh_cc.c: control-core firmware of the EMU threshold-interrupt test (top_emu_thresh; no
 * compute hart runs). Every corrected event is a check-bit flip of one ITCM word: the firmware
 * arms the ITCM injection register, stores the word (the store takes the flip), loads it (the
 * RAM read finds a single-bit error: one corrected event of the ITCM source) and stores it again
 * clean (so that no corrected word is left to a pending write-back or to the next injection).
 * ERR_SRC_ITCM maps to record bank 0 in both shipped configurations (doc/units/emu.rst, Record
 * banks). B_CTRL of the bank holds only the threshold interrupt enable: the records of the
 * corrected events never raise the interrupt, so every EMU interrupt (mip bit 16) is the
 * threshold's. The handler logs the count and SUMMARY it reads and removes the cause as the
 * phase asks: it clears the count, raises the threshold above the count, or turns the threshold
 * interrupt off, then waits until mip bit 16 has fallen (irq_o is a level).
 * Phases (marker IDSCP_MARK(0)), expected values from doc/units/emu.rst:
 * 1. threshold N, N - 1 events: count 1 .. N - 1, no interrupt, threshold flag clear;
 * 2. the N-th event: the interrupt, count N seen by the handler, which clears the count;
 * 3. N more events: the interrupt at N, the handler raises the threshold to N + 1; the next
 *    event raises it again at count N + 1 (handler clears the count);
 * 4. threshold 0 (off): events and a count written to 0xFFFF raise no flag and no interrupt;
 * 5. saturation: count written to 0xFFFD, threshold 0xFFFF: no interrupt at 0xFFFE, the
 *    interrupt at 0xFFFF (handler turns the enable off); one more event leaves 0xFFFF with the
 *    flag set; enabling the interrupt again raises it at once (handler clears the count).
 * Reports in the mailbox: IDSCP_MBOX_AUX(0) the interrupts taken, AUX(1..5) the count each
 * handler entry read, AUX(6) the corrected events provoked. Returns 0 when every check held,
 * else the number of the failed check. */
#include "idscp_sw.h"
#include "idscp_drv.h"

#define BANK 0u
/* The test word: lane 0 of an ITCM row that no code or data of the image occupies (the testbench
 * checks the image), inside the 4 KB ITCM of the bring-up configuration. */
#define WORD_ADDR 0x00000F00u
#define WORD_VALUE 0x3C5A0F96u
#define INJ_BIT (IDSCP_SECDED_DATA_BITS + 2u) /* a check bit: the data read stay correct */
#define THRESH_N 4u
#define OFF_EVENTS 3u
#define COUNT_MAX 0xFFFFu
#define SAT_START 0xFFFDu
#define MAX_POLLS 20000u
#define QUIET_READS 16u /* register reads that span far more than the 4-cycle flag latency */
#define LOG_MAX 5u
#define MIP_EMU IDSCP_MIP_LOCAL(IDSCP_CC_LOCAL_EMU)
#define SUMMARY_TH (1u << (IDSCP_EMU_SUMMARY_THRESH_SHIFT + BANK))
#define AUX_IRQS 0u
#define AUX_LOG 1u
#define AUX_EVENTS 6u

#define PHASE_BELOW 0x71u
#define PHASE_REACH 0x72u
#define PHASE_RAISE 0x73u
#define PHASE_OFF 0x74u
#define PHASE_SAT 0x75u
#define PHASE_END 0x7Fu

/* What the handler does to remove the interrupt's cause. */
#define MODE_CLEAR 0u
#define MODE_RAISE 1u
#define MODE_DISABLE 2u

static volatile unsigned irq_n;
static volatile unsigned mode;
static volatile unsigned bad_trap;
static volatile unsigned log_count[LOG_MAX];
static volatile unsigned log_summary[LOG_MAX];
static unsigned events;

void __attribute__((interrupt("machine"), aligned(4))) thresh_trap(void) {
  unsigned cause = IDSCP_CSR_READ(mcause);
  unsigned n = irq_n;
  unsigned count;
  unsigned i;
  if (cause != (IDSCP_MCAUSE_INTERRUPT_MASK | (IDSCP_MIP_LOCAL_BASE + IDSCP_CC_LOCAL_EMU))) {
    /* An exception (skipped) or another interrupt (all interrupts off): recorded for the
     * verdict. */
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
  count = idscp_emu_ce_count(BANK);
  if (n < LOG_MAX) {
    log_count[n] = count;
    log_summary[n] = idscp_emu_summary();
  }
  if (mode == MODE_RAISE) idscp_emu_set_threshold(BANK, count + 1u);
  else if (mode == MODE_DISABLE) idscp_emu_set_ctrl(BANK, 0u);
  else idscp_emu_set_ce_count(BANK, 0u);
  for (i = 0; i < MAX_POLLS && (IDSCP_CSR_READ(mip) & MIP_EMU); i++) {
  }
  if (IDSCP_CSR_READ(mip) & MIP_EMU) bad_trap = 2u;
  irq_n = n + 1u;
}

/* Accesses of the test word as plain word loads and stores (the compiler takes an object at a
 * constant address this low for a null-pointer access). */
static void word_store(unsigned addr, unsigned v) {
  __asm__ volatile("sw %0, 0(%1)" : : "r"(v), "r"(addr) : "memory");
}

static unsigned word_load(unsigned addr) {
  unsigned v;
  __asm__ volatile("lw %0, 0(%1)" : "=r"(v) : "r"(addr) : "memory");
  return v;
}

/* One corrected event; returns 0 when the injection was not taken or the data read was wrong. */
static int event(void) {
  idscp_inj_arm(IDSCP_INJ_ITCM, INJ_BIT);
  word_store(WORD_ADDR, WORD_VALUE);
  if (idscp_inj_armed(IDSCP_INJ_ITCM)) return 0;
  if (word_load(WORD_ADDR) != WORD_VALUE) return 0;
  word_store(WORD_ADDR, WORD_VALUE);
  events++;
  return 1;
}

static int wait_count(unsigned want) {
  unsigned i;
  for (i = 0; i < MAX_POLLS && idscp_emu_ce_count(BANK) != want; i++) {
  }
  return idscp_emu_ce_count(BANK) == want;
}

static int wait_irqs(unsigned want) {
  unsigned i;
  for (i = 0; i < MAX_POLLS && irq_n < want; i++) {
  }
  return irq_n == want;
}

/* No interrupt beyond want, no flag and no pending mip bit over QUIET_READS reads of the count,
 * which must keep the value count. */
static int quiet(unsigned want_irqs, unsigned count, unsigned flag) {
  unsigned i;
  for (i = 0; i < QUIET_READS; i++) {
    if (idscp_emu_ce_count(BANK) != count) return 0;
  }
  if ((idscp_emu_summary() & SUMMARY_TH) != (flag ? SUMMARY_TH : 0u)) return 0;
  if (IDSCP_CSR_READ(mip) & MIP_EMU) return 0;
  return irq_n == want_irqs && bad_trap == 0u;
}

/* A logged handler entry: the count read and the bank's threshold flag set in SUMMARY. */
static int logged(unsigned k, unsigned count) {
  return log_count[k] == count && (log_summary[k] & SUMMARY_TH) != 0u;
}

static int run_phases(void) {
  unsigned k;
  /* 1. Below the threshold. */
  IDSCP_MARK(0) = PHASE_BELOW;
  idscp_emu_set_threshold(BANK, THRESH_N);
  idscp_emu_set_ctrl(BANK, IDSCP_EMU_B_CTRL_THR_IE_MASK);
  for (k = 1; k < THRESH_N; k++) {
    if (!event()) return 10;
    if (!wait_count(k)) return 11;
    if (!quiet(0u, k, 0u)) return 12;
  }
  /* 2. The N-th event. */
  IDSCP_MARK(0) = PHASE_REACH;
  mode = MODE_CLEAR;
  if (!event()) return 20;
  if (!wait_irqs(1u)) return 21;
  if (!logged(0u, THRESH_N)) return 22;
  if (!quiet(1u, 0u, 0u)) return 23;
  /* 3. Threshold raised by the handler. */
  IDSCP_MARK(0) = PHASE_RAISE;
  mode = MODE_RAISE;
  for (k = 1; k < THRESH_N; k++) {
    if (!event()) return 30;
    if (!wait_count(k)) return 31;
  }
  if (!event()) return 32;
  if (!wait_irqs(2u)) return 33;
  if (!logged(1u, THRESH_N)) return 34;
  if (IDSCP_REG(IDSCP_EMU_BASE, IDSCP_EMU_B_CE_THRESH(BANK)) != THRESH_N + 1u) return 35;
  if (!quiet(2u, THRESH_N, 0u)) return 36;
  mode = MODE_CLEAR;
  if (!event()) return 37;
  if (!wait_irqs(3u)) return 38;
  if (!logged(2u, THRESH_N + 1u)) return 39;
  if (!quiet(3u, 0u, 0u)) return 40;
  /* 4. Threshold 0: off. */
  IDSCP_MARK(0) = PHASE_OFF;
  idscp_emu_set_threshold(BANK, 0u);
  for (k = 1; k <= OFF_EVENTS; k++) {
    if (!event()) return 41;
    if (!wait_count(k)) return 42;
  }
  if (!quiet(3u, OFF_EVENTS, 0u)) return 43;
  idscp_emu_set_ce_count(BANK, COUNT_MAX);
  if (!wait_count(COUNT_MAX)) return 44;
  if (!quiet(3u, COUNT_MAX, 0u)) return 45;
  /* 5. Saturation: the count is written before the threshold, so that the flag stays clear. */
  IDSCP_MARK(0) = PHASE_SAT;
  mode = MODE_DISABLE;
  idscp_emu_set_ce_count(BANK, SAT_START);
  idscp_emu_set_threshold(BANK, COUNT_MAX);
  if (!wait_count(SAT_START)) return 50;
  if (!event()) return 51;
  if (!wait_count(SAT_START + 1u)) return 52;
  if (!quiet(3u, SAT_START + 1u, 0u)) return 53;
  if (!event()) return 54;
  if (!wait_irqs(4u)) return 55;
  if (!logged(3u, COUNT_MAX)) return 56;
  if (idscp_emu_ctrl(BANK) != 0u) return 57;
  if (!quiet(4u, COUNT_MAX, 1u)) return 58;
  if (!event()) return 59;
  if (!quiet(4u, COUNT_MAX, 1u)) return 60;
  mode = MODE_CLEAR;
  idscp_emu_set_ctrl(BANK, IDSCP_EMU_B_CTRL_THR_IE_MASK);
  if (!wait_irqs(5u)) return 61;
  if (!logged(4u, COUNT_MAX)) return 62;
  if (!quiet(5u, 0u, 0u)) return 63;
  return 0;
}

int main(void) {
  idscp_err_record_t rec;
  unsigned k;
  int r;
  IDSCP_MBOX_AUX(AUX_IRQS) = 0;
  for (k = 0; k < LOG_MAX; k++) IDSCP_MBOX_AUX(AUX_LOG + k) = 0;
  IDSCP_MBOX_AUX(AUX_EVENTS) = 0;
  idscp_emu_set_ctrl(BANK, 0u);
  (void)idscp_emu_take(BANK, &rec);
  idscp_emu_set_threshold(BANK, 0u);
  idscp_emu_set_ce_count(BANK, 0u);
  word_store(WORD_ADDR, WORD_VALUE);
  IDSCP_CSR_WRITE(mtvec, (unsigned)thresh_trap);
  IDSCP_CSR_WRITE(mie, MIP_EMU);
  idscp_irq_global_enable();
  r = run_phases();
  idscp_irq_global_disable();
  if (r == 0 && bad_trap != 0u) r = 90;
  IDSCP_MBOX_AUX(AUX_IRQS) = irq_n;
  for (k = 0; k < LOG_MAX; k++) IDSCP_MBOX_AUX(AUX_LOG + k) = log_count[k];
  IDSCP_MBOX_AUX(AUX_EVENTS) = events;
  IDSCP_MARK(0) = PHASE_END;
  return r;
}
