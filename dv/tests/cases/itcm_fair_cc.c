/* itcm_fair_cc.c: control-core firmware of the ITCM fetch fairness test (top_itcm_fair;
 * itcm_fair_test.h, itcm_fair_cmp.S). Maps segment 8 as cacheable memory open to the compute
 * harts, starts harts 1..4 at FAIR_ENTRY and then polls the command word in the DTCM from its
 * ITCM code (a load and a branch). A restart command restarts hart FAIR_RESTART_HART through the
 * run controller (RESTART bit; the restart PC stays FAIR_ENTRY), waits for its EVENT done bit
 * and clears it (with the quiesce time-out bit); a stop command clears every RUN bit and ends.
 * Returns 0, or the number of the failed check. */
#include "idscp_sw.h"
#include "itcm_fair_test.h"

#define SEG8_VALUE (0x008u | IDSCP_SEG_CACHEABLE | IDSCP_SEG_CMP_ENABLE)
#define RC_RESTART_REG IDSCP_REG32(IDSCP_RC_BASE + IDSCP_RC_RESTART)
#define RC_EVENT_REG IDSCP_REG32(IDSCP_RC_BASE + IDSCP_RC_EVENT)
#define RESTART_BIT (1u << FAIR_RESTART_HART)
#define EVENT_DONE_BIT (1u << (IDSCP_RC_EVENT_DONE_SHIFT + FAIR_RESTART_HART))
#define EVENT_TIMEOUT_BIT (1u << (IDSCP_RC_EVENT_TIMEOUT_SHIFT + FAIR_RESTART_HART))
#define MAX_EVENT_POLLS 100000u
#define NUM_HARTS 4u

int main(void) {
  unsigned h;
  unsigned cmd;
  unsigned last = 0;
  unsigned n;
  unsigned restarts = 0;
  IDSCP_SEG(8) = SEG8_VALUE;
  if (IDSCP_SEG(8) != SEG8_VALUE) return 2;
  IDSCP_MBOX_AUX(FAIR_AUX_CMD) = 0;
  IDSCP_MBOX_AUX(FAIR_AUX_RESTARTS) = 0;
  for (h = 1; h <= NUM_HARTS; h++) IDSCP_RC_RESTART_PC_REG(h) = FAIR_ENTRY;
  IDSCP_RC_RUN_REG = FAIR_HARTS;
  for (;;) {
    do {
      cmd = IDSCP_MBOX_AUX(FAIR_AUX_CMD);
    } while (cmd == last);
    last = cmd;
    if ((cmd & FAIR_CMD_MASK) == FAIR_CMD_STOP) break;
    if ((cmd & FAIR_CMD_MASK) != FAIR_CMD_RESTART) return 3;
    RC_RESTART_REG = RESTART_BIT;
    for (n = 0; (RC_EVENT_REG & EVENT_DONE_BIT) == 0u; n++) {
      if (n == MAX_EVENT_POLLS) return 4;
    }
    RC_EVENT_REG = EVENT_DONE_BIT | EVENT_TIMEOUT_BIT;
    restarts++;
    IDSCP_MBOX_AUX(FAIR_AUX_RESTARTS) = restarts;
  }
  IDSCP_RC_RUN_REG = 0;
  return 0;
}
