/* wdt_reboot_cc.c: control-core firmware of the watchdog reboot test (top_wdt_reboot; no
 * compute hart runs; constants in wdt_reboot_test.h; expected values from doc/units/wdt.rst,
 * Registers, Behaviour and Crossing resets, and doc/integration.rst, Reset sequence).
 * First boot (RESET_CAUSE reads 0 after power-on): the firmware configures the watchdog (stage 1
 * WDT_RB_STAGE1, stage 2 WDT_RB_STAGE2, harts 1 and 2 monitored, never started), enables and
 * locks it, kicks once and waits without kicking. Stage 2 expires; the testbench's SoC model
 * answers the reset request with rst_core_ni alone and boots the complex again.
 * Second boot (RESET_CAUSE COUNT not 0): RESET_CAUSE reads STAGE2, MISSED = harts 1 and 2,
 * COUNT 1; STATUS kept (stage 2 and the stage-1 time-outs of harts 1 and 2); the configuration
 * and lock kept (a CTRL write is ignored). The firmware clears RESET_CAUSE (W1C of every field)
 * and STATUS and reads both back as 0. It does not kick: stage 2 expires again only after a
 * kick. Returns 0 when every check held, else the number of the failed check. */
#include "idscp_sw.h"
#include "idscp_drv.h"
#include "wdt_reboot_test.h"

#define WDT(off) IDSCP_REG32(IDSCP_WDT_BASE + (off))
#define RESET_CAUSE 0x01Cu
#define CAUSE_STAGE2 0x80000000u
#define CAUSE_COUNT_SHIFT 16u
#define CAUSE_COUNT_MASK 0x00FF0000u
#define CTRL_ENABLE 0x1u
#define CTRL_LOCK 0x2u
#define STATUS_STAGE2 0x80000000u
#define MAX_WAIT_READS 20000u

static int first_boot(void) {
  unsigned n;
  IDSCP_MARK(0) = WDT_RB_PHASE_CONFIG;
  WDT(IDSCP_WDT_STAGE1) = WDT_RB_STAGE1;
  WDT(IDSCP_WDT_STAGE2) = WDT_RB_STAGE2;
  WDT(IDSCP_WDT_MONITOR) = WDT_RB_MONITOR;
  WDT(IDSCP_WDT_STATUS) = 0xFFFFFFFFu;
  WDT(IDSCP_WDT_CTRL) = CTRL_ENABLE | CTRL_LOCK;
  if (WDT(IDSCP_WDT_CTRL) != (CTRL_ENABLE | CTRL_LOCK)) return 2;
  idscp_wdt_kick();
  IDSCP_MARK(0) = WDT_RB_PHASE_WAIT;
  /* The watchdog resets the core within WDT_RB_STAGE2 clk_aon cycles; this loop is far longer. */
  for (n = 0; n < MAX_WAIT_READS; n++) (void)WDT(IDSCP_WDT_STATUS);
  return 3;
}

int main(void) {
  unsigned cause = WDT(RESET_CAUSE);
  unsigned status;
  unsigned v;
  if (cause == 0u) return first_boot();

  IDSCP_MARK(0) = WDT_RB_PHASE_CAUSE;
  status = WDT(IDSCP_WDT_STATUS);
  IDSCP_MBOX_AUX(WDT_RB_AUX_CAUSE) = cause;
  IDSCP_MBOX_AUX(WDT_RB_AUX_STATUS) = status;
  if (cause != (CAUSE_STAGE2 | (1u << CAUSE_COUNT_SHIFT) | WDT_RB_MONITOR)) return 4;
  if (status != (STATUS_STAGE2 | WDT_RB_MONITOR)) return 5;
  if (WDT(IDSCP_WDT_CTRL) != (CTRL_ENABLE | CTRL_LOCK)) return 6;
  if (WDT(IDSCP_WDT_STAGE1) != WDT_RB_STAGE1) return 7;
  if (WDT(IDSCP_WDT_STAGE2) != WDT_RB_STAGE2) return 8;
  if (WDT(IDSCP_WDT_MONITOR) != WDT_RB_MONITOR) return 9;
  /* Lock kept through the core reset. */
  WDT(IDSCP_WDT_CTRL) = 0;
  if (WDT(IDSCP_WDT_CTRL) != (CTRL_ENABLE | CTRL_LOCK)) return 10;
  /* Read and clear. */
  WDT(RESET_CAUSE) = 0xFFFFFFFFu;
  v = WDT(RESET_CAUSE);
  IDSCP_MBOX_AUX(WDT_RB_AUX_CLEARED) = v;
  if (v != 0u) return 11;
  WDT(IDSCP_WDT_STATUS) = 0xFFFFFFFFu;
  if (WDT(IDSCP_WDT_STATUS) != 0u) return 12;
  IDSCP_MARK(0) = WDT_RB_PHASE_END;
  return 0;
}
