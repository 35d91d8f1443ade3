/* cc_dbg_claim.c: control-core firmware of the debug-read test (dbg_claim_test.h,
 * dbg_claim_cmp.c). In bringup-min (DBGC_BRINGUP_MIN) it first maps segment 8, hart 1's code.
 * Sets source DBGC_SRC to level mode with priority DBGC_PRIO, enables it for target 1 only
 * (threshold 0), marks DBGC_MARK_SETUP (the testbench then raises the source's input), starts
 * hart 1 and waits for its done word. Returns 0 when every step held. */
#include "idscp_sw.h"
#include "idscp_drv.h"
#include "dbg_claim_test.h"

int main(void) {
  unsigned n;
#ifdef DBGC_BRINGUP_MIN
  IDSCP_SEG(8) = DBGC_SEG8_VALUE;
  if (IDSCP_SEG(8) != DBGC_SEG8_VALUE) return 20;
#endif
  IDSCP_MBOX_DONE(DBGC_HART) = 0;
  IDSCP_MBOX_RESULT(DBGC_HART) = 0;
  IDSCP_MBOX_EXIT(DBGC_HART) = 0;
  IDSCP_MBOX_AUX(DBGC_HART) = 0;
  IDSCP_MARK(DBGC_HART) = 0;
  idscp_intc_set_edge(DBGC_SRC, 0);
  idscp_intc_set_prio(DBGC_SRC, DBGC_PRIO);
  idscp_intc_set_threshold(DBGC_HART, 0);
  idscp_intc_enable(DBGC_HART, DBGC_SRC);
  IDSCP_MARK(0) = DBGC_MARK_SETUP;
  idscp_rc_set_restart_pc(DBGC_HART, DBGC_CMP_ENTRY);
  idscp_rc_set_run(1u << DBGC_HART);
  for (n = 0; IDSCP_MBOX_DONE(DBGC_HART) != IDSCP_DONE_MAGIC; n++) {
    if (n >= DBGC_MAX_POLLS) return 1;
  }
  return 0;
}
