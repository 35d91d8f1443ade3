/* restart_unc_cc.c: control-core firmware of the restart test (top_restart_unc;
 * restart_unc_test.h, restart_unc_cmp.S). Maps segment 9 as device memory open to the compute
 * harts, sets the AXI response TIMEOUT to the testbench's parameter word, INTC T_THRESHOLD[1] to
 * RU_THRESH and clears RU_AMO_WORD and the mailbox words of the run (each read back where the
 * register chapter makes it readable; hart 1's heartbeat flag must be clear), starts hart 1 at
 * RU_ENTRY and polls the go word from its ITCM code. At the go word it writes RESTART_PC[1] =
 * RU_NEW_ENTRY and RESTART bit 1, waits for the EVENT done bit of hart 1 and reports EVENT
 * (the quiesce time-out bit may be set: the hart had an uncached load outstanding), then waits
 * for hart 1's exit word and checks it and hart 1's heartbeat flag (set by the new program's
 * fast-page write). Returns 0, or the number of the failed check. */
#include "idscp_sw.h"
#include "restart_unc_test.h"

#define SEG9_VALUE (0x009u | IDSCP_SEG_DEVICE | IDSCP_SEG_CMP_ENABLE)
#define TIMEOUT_REG IDSCP_REG32(IDSCP_SEG_BASE + IDSCP_SEG_TIMEOUT)
#define THRESH_REG IDSCP_REG32(IDSCP_INTC_BASE + IDSCP_INTC_T_THRESHOLD(1))
#define FLAGS_REG IDSCP_REG32(IDSCP_HEARTBEAT_BASE + IDSCP_HEARTBEAT_FLAGS)
#define RC_RESTART_REG IDSCP_REG32(IDSCP_RC_BASE + IDSCP_RC_RESTART)
#define RC_EVENT_REG IDSCP_REG32(IDSCP_RC_BASE + IDSCP_RC_EVENT)
#define AMO_WORD IDSCP_REG32(RU_AMO_WORD)
#define HART_BIT 0x2u
#define EVENT_DONE_BIT (HART_BIT << IDSCP_RC_EVENT_DONE_SHIFT)
#define EVENT_TIMEOUT_BIT (HART_BIT << IDSCP_RC_EVENT_TIMEOUT_SHIFT)
#define MAX_POLLS 100000u

int main(void) {
  unsigned timeout = IDSCP_MBOX_AUX(RU_AUX_PARAM);
  unsigned n;
  unsigned v;
  IDSCP_SEG(9) = SEG9_VALUE;
  if (IDSCP_SEG(9) != SEG9_VALUE) return 2;
  TIMEOUT_REG = timeout;
  if (TIMEOUT_REG != timeout) return 3;
  THRESH_REG = RU_THRESH;
  if (THRESH_REG != RU_THRESH) return 4;
  if ((FLAGS_REG & HART_BIT) != 0u) return 5;
  AMO_WORD = 0;
  IDSCP_MBOX_AUX(RU_AUX_GO) = 0;
  IDSCP_MBOX_AUX(RU_AUX_STOP) = 0;
  IDSCP_MBOX_AUX(RU_AUX_ITERS) = 0;
  IDSCP_MBOX_AUX(RU_AUX_BAD) = 0;
  IDSCP_MBOX_AUX(RU_AUX_EVENT) = 0;
  IDSCP_MBOX_AUX(RU_AUX_FLAGS) = 0;
  IDSCP_MBOX_EXIT(1) = 0;
  IDSCP_RC_RESTART_PC_REG(1) = RU_ENTRY;
  IDSCP_RC_RUN_REG = HART_BIT;
  while (IDSCP_MBOX_AUX(RU_AUX_GO) != RU_GO_MAGIC) {
  }
  IDSCP_RC_RESTART_PC_REG(1) = RU_NEW_ENTRY;
  RC_RESTART_REG = HART_BIT;
  for (n = 0; ((v = RC_EVENT_REG) & EVENT_DONE_BIT) == 0u; n++) {
    if (n == MAX_POLLS) return 6;
  }
  IDSCP_MBOX_AUX(RU_AUX_EVENT) = v;
  RC_EVENT_REG = EVENT_DONE_BIT | EVENT_TIMEOUT_BIT;
  for (n = 0; (v = IDSCP_MBOX_EXIT(1)) == 0u; n++) {
    if (n == MAX_POLLS) return 7;
  }
  IDSCP_MBOX_AUX(RU_AUX_FLAGS) = FLAGS_REG;
  if (v != 1u) return 8;
  if ((FLAGS_REG & HART_BIT) == 0u) return 9;
  return 0;
}
