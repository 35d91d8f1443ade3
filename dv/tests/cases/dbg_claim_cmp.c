/* dbg_claim_cmp.c: compute hart 1 of the debug-read test (dbg_claim_test.h, cc_dbg_claim.c).
 * Machine external interrupts stay disabled (mie.MEIE 0): the hart polls mip. It waits for
 * meip (source DBGC_SRC pending for target 1) and marks DBGC_MARK_PENDING; the testbench then
 * reads T_CLAIM[1] through the debug module's system bus and writes DBGC_GO. A debug read has no
 * side effect, so meip must still be set and the hart's own claim must return the source
 * (DBGC_CLAIM_VALUE). After the testbench lowered the input (DBGC_LOWERED) the hart completes
 * the source and checks that it is no longer pending. RESULT(1) holds the claim value; the
 * verdict is 0 when every check held. */
#include "idscp_sw.h"
#include "idscp_drv.h"
#include "dbg_claim_test.h"

#define MEIP_MASK (1u << IDSCP_MIP_MEIP_BIT)

static unsigned meip(void) { return IDSCP_CSR_READ(mip) & MEIP_MASK; }

static int wait_aux(unsigned v) {
  unsigned n;
  for (n = 0; IDSCP_MBOX_AUX(0) != v; n++) {
    if (n >= DBGC_MAX_POLLS) return 0;
  }
  return 1;
}

int main(void) {
  unsigned fail = 0;
  unsigned claim = 0;
  unsigned n;
  for (n = 0; meip() == 0u; n++) {
    if (n >= DBGC_MAX_POLLS) {
      fail |= DBGC_FAIL_TIMEOUT;
      break;
    }
  }
  IDSCP_MARK(DBGC_HART) = DBGC_MARK_PENDING;
  if (!wait_aux(DBGC_GO)) fail |= DBGC_FAIL_TIMEOUT;
  if (meip() == 0u) fail |= DBGC_FAIL_MEIP;
  claim = idscp_intc_claim(DBGC_HART);
  if (claim != DBGC_CLAIM_VALUE) fail |= DBGC_FAIL_CLAIM;
  IDSCP_MARK(DBGC_HART) = DBGC_MARK_CLAIMED;
  if (!wait_aux(DBGC_LOWERED)) fail |= DBGC_FAIL_TIMEOUT;
  idscp_intc_complete(DBGC_HART, DBGC_SRC);
  for (n = 0; idscp_intc_pending(0) & (1u << DBGC_SRC); n++) {
    if (n >= DBGC_MAX_POLLS) {
      fail |= DBGC_FAIL_PENDING;
      break;
    }
  }
  IDSCP_MBOX_RESULT(DBGC_HART) = claim;
  IDSCP_MBOX_AUX(DBGC_HART) = fail;
  IDSCP_MBOX_DONE(DBGC_HART) = IDSCP_DONE_MAGIC;
  return fail;
}
