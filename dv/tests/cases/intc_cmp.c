/* intc_cmp.c: compute harts of the interrupt test (intc_hart.c; harts 1..4, in bring-up 1 and
 * 2). RESULT(h) = the CRC32 check value and DONE(h) = done magic when the hart's checks held. */
#include "idscp_sw.h"
#include "intc_test.h"

#define RESULT_FAIL_BASE 0xBAD00000u

unsigned intc_hart_run(unsigned h, int (*between)(void));

int main(void) {
  unsigned h;
  unsigned f;
  __asm__ volatile("csrr %0, mhartid" : "=r"(h));
  f = intc_hart_run(h, 0);
  IDSCP_MBOX_RESULT(h) = f ? (RESULT_FAIL_BASE | f) : IDSCP_CRC32_CHECK;
  IDSCP_MBOX_DONE(h) = IDSCP_DONE_MAGIC;
  return f != 0u;
}
