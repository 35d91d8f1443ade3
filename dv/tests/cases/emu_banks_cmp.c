/* emu_banks_cmp.c: compute harts of the EMU bank test (top_emu_banks; emu_banks_test.h,
 * emu_banks_cc.c). Hart 1 loads the DTCM bank 0 word EB_D0_WORD; hart 2 stores EB_DC_LINE's word
 * 0, waits for the store with a FENCE and loads the word (a D-cache fill, which the armed
 * injection flips, then hits); each EB_HART_LOADS times once the control core's go word is set.
 * Every load must return the stored value (the error is corrected). Code in external memory; no
 * data of its own outside the DTCM stacks and the mailbox, so that hart 2's fill is the only
 * D-cache fill after the injection is armed. */
#include "idscp_sw.h"
#include "idscp_drv.h"
#include "emu_banks_test.h"

int main(void) {
  unsigned h = idscp_hart_id();
  unsigned bad = 0;
  unsigned addr = (h == 1u) ? EB_D0_WORD : EB_DC_LINE;
  unsigned want = (h == 1u) ? EB_VALUE(1u) : EB_VALUE(3u);
  while (IDSCP_MBOX_AUX(EB_AUX_GO) != EB_GO_MAGIC) {
  }
  if (h == 2u) {
    IDSCP_REG32(addr) = want;
    idscp_fence();
  }
  for (unsigned i = 0; i < EB_HART_LOADS; i++) {
    if (IDSCP_REG32(addr) != want) bad++;
  }
  IDSCP_MBOX_AUX(EB_AUX_HART(h)) = 1u;
  IDSCP_MBOX_RESULT(h) = bad ? (0xBAD00000u | bad) : IDSCP_CRC32_CHECK;
  IDSCP_MBOX_DONE(h) = IDSCP_DONE_MAGIC;
  return bad != 0u;
}
