/* cc_wdt.c: control-core firmware of the watchdog test (wdt_test.h, wdt_cmp.c).
 * In bringup-min (WDT_BRINGUP_MIN) it first maps segment 8, where hart 1's code is.
 * Phase 1: the watchdog monitors hart 1 (stage 1 WDT_STAGE1_RUN, stage 2 far away); the
 *   firmware kicks only when every monitored hart has its heartbeat flag. Hart 1 hangs, no kick
 *   comes, stage 1 expires: the watchdog interrupt of hart 1 (mip bit 16 + 3 + h) enters the
 *   handler, which checks STATUS, restarts hart 1 at its entry (its checkpoint is the
 *   known-good context), clears the STATUS bit and kicks. The firmware waits for hart 1's done
 *   word and checks the EMU record of the stage-1 expiry (watchdog, uncorrected, hart 1).
 * Phase 2 (directed): stage 1 WDT_STAGE1_SWEEP, the never-started hart 2 monitored (its flag
 *   stays clear, so every expiry is a time-out); kicks at intervals swept in core-cycle steps
 *   across the stage-1 period (with a second limit one clk_aon cycle longer), so that some kick
 *   executes at the clk_aon edge of an expiry (the testbench finds those edges and checks the
 *   chapter's outcome: the expiry stands and the count restarts). The firmware checks that
 *   time-outs were recorded.
 * Phase 3: nothing monitored, stage 2 WDT_STAGE2_END, one kick and no more: stage 2 expires
 *   (STATUS bit 31, the reset request checked by the testbench, the EMU fatal record of the
 *   watchdog with hart 0).
 * Returns 0 when every check held, else the number of the failed check. */
#include "idscp_sw.h"
#include "idscp_drv.h"
#include "wdt_test.h"

#define MAX_POLLS 200000u
#ifdef WDT_BRINGUP_MIN
#define EMU_BANK_WDT IDSCP_EMU_BANK2_OTHER
#else
#define EMU_BANK_WDT IDSCP_EMU_BANK8_SYSTEM
#endif
#define WDT_IRQ(h) IDSCP_MIP_LOCAL(IDSCP_CC_LOCAL_WDT(h))
#define SEG8_VALUE (0x008u | IDSCP_SEG_CACHEABLE | IDSCP_SEG_CMP_ENABLE)

static volatile unsigned wdt_irqs;
static volatile unsigned wdt_irq_status;
static volatile unsigned restart_ok;

void __attribute__((interrupt("machine"), aligned(4))) wdt_trap(void) {
  unsigned st = idscp_wdt_status();
  wdt_irq_status = st;
  wdt_irqs = wdt_irqs + 1u;
  if (st & (1u << WDT_HART)) {
    restart_ok = idscp_rc_restart_harts(1u << WDT_HART, WDT_CMP_ENTRY, MAX_POLLS);
    idscp_wdt_clear_status(1u << WDT_HART);
    idscp_wdt_kick();
  }
  /* The interrupt falls before the response of the clearing write leaves the watchdog. */
}

static int expect_wdt_record(unsigned sev, unsigned hart) {
  idscp_err_record_t rec;
  unsigned want = IDSCP_EMU_B_STATUS_VALID_MASK | (sev << IDSCP_EMU_B_STATUS_SEV_SHIFT) |
                  (IDSCP_ERR_SRC_WDT << IDSCP_EMU_B_STATUS_SRC_SHIFT) |
                  (hart << IDSCP_EMU_B_STATUS_HART_SHIFT);
  unsigned n;
  for (n = 0; n < MAX_POLLS && !idscp_emu_read(EMU_BANK_WDT, &rec); n++) {
  }
  idscp_emu_clear_rec(EMU_BANK_WDT, &rec);
  return (rec.status & ~(IDSCP_EMU_B_STATUS_OVERFLOW_MASK | IDSCP_EMU_B_STATUS_SEQ_MASK)) == want &&
         rec.addr == 0u &&
         rec.syndrome == 0u;
}

static unsigned cycles(void) { return IDSCP_CSR_READ(mcycle); }

int main(void) {
  idscp_err_record_t rec;
  unsigned n;
  unsigned k;
  unsigned p;
  unsigned monitor = 1u << WDT_HART;
#ifdef WDT_BRINGUP_MIN
  /* The compute program runs from external memory. */
  IDSCP_SEG(8) = SEG8_VALUE;
  if (IDSCP_SEG(8) != SEG8_VALUE) return 9;
#endif
  IDSCP_MBOX_DONE(WDT_HART) = 0;
  IDSCP_MBOX_RESULT(WDT_HART) = 0;
  IDSCP_MBOX_EXIT(WDT_HART) = 0;
  (void)idscp_emu_take(EMU_BANK_WDT, &rec);
  IDSCP_CSR_WRITE(mtvec, (unsigned)wdt_trap);
  IDSCP_CSR_WRITE(mie, WDT_IRQ(WDT_HART));
  idscp_irq_global_enable();

  /* Phase 1: hang, stage-1 interrupt, restart from the checkpoint. */
  IDSCP_MARK(0) = WDT_PHASE_RUN;
  idscp_wdt_configure(WDT_STAGE1_RUN, WDT_STAGE2_RUN, monitor, 0);
  idscp_rc_set_restart_pc(WDT_HART, WDT_CMP_ENTRY);
  idscp_rc_set_run(1u << WDT_HART);
  for (n = 0; IDSCP_MBOX_DONE(WDT_HART) != IDSCP_DONE_MAGIC; n++) {
    if (n >= MAX_POLLS) return 1;
    if ((idscp_wdt_flags() & monitor) == monitor) idscp_wdt_kick();
  }
  /* Hart 1 sends no more heartbeats: stop monitoring it before its flag is missed. */
  IDSCP_REG32(IDSCP_WDT_BASE + IDSCP_WDT_MONITOR) = 0;
  idscp_wdt_kick();
  if (wdt_irqs != 1u) return 2;
  if ((wdt_irq_status & (1u << WDT_HART)) == 0u) return 3;
  if (!restart_ok) return 4;
  if (!expect_wdt_record(IDSCP_SEV_UNCORRECTED, WDT_HART)) return 5;

  /* Phase 2: kicks swept across the stage-1 expiry (interrupt of hart 2 not enabled). */
  IDSCP_MARK(0) = WDT_PHASE_SWEEP;
  IDSCP_REG32(IDSCP_WDT_BASE + IDSCP_WDT_MONITOR) = 1u << WDT_IDLE_HART;
  /* The kick's clock-domain crossing places it on every other clk_aon edge of the period: the
   * sweep runs with two stage-1 limits of both parities. */
  for (p = 0; p < WDT_SWEEP_LIMITS; p++) {
    IDSCP_REG32(IDSCP_WDT_BASE + IDSCP_WDT_STAGE1) = WDT_STAGE1_SWEEP + p;
    idscp_wdt_clear_status(1u << WDT_IDLE_HART);
    idscp_wdt_kick();
    for (k = 0; k < WDT_SWEEP_TRIALS; k++) {
      unsigned t0 = cycles();
      while (cycles() - t0 < WDT_SWEEP_START_CORE + p * WDT_CORE_PER_AON + k) {
      }
      idscp_wdt_kick();
    }
  }
  if ((idscp_wdt_status() & (1u << WDT_IDLE_HART)) == 0u) return 6;
  idscp_wdt_clear_status(1u << WDT_IDLE_HART);
  (void)idscp_emu_take(EMU_BANK_WDT, &rec);

  /* Phase 3: stage 2, no more kicks. */
  IDSCP_MARK(0) = WDT_PHASE_STAGE2;
  IDSCP_REG32(IDSCP_WDT_BASE + IDSCP_WDT_MONITOR) = 0;
  IDSCP_REG32(IDSCP_WDT_BASE + IDSCP_WDT_STAGE1) = IDSCP_WDT_STAGE1_RESET;
  IDSCP_REG32(IDSCP_WDT_BASE + IDSCP_WDT_STAGE2) = WDT_STAGE2_END;
  (void)idscp_emu_take(EMU_BANK_WDT, &rec);
  idscp_wdt_kick();
  for (n = 0; (idscp_wdt_status() & IDSCP_WDT_STATUS_STAGE2_MASK) == 0u; n++) {
    if (n >= MAX_POLLS) return 7;
  }
  if (!expect_wdt_record(IDSCP_SEV_FATAL, 0)) return 8;
  IDSCP_MARK(0) = WDT_PHASE_END;
  return 0;
}
