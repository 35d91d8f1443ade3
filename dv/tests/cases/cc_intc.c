/* cc_intc.c: control-core firmware of the interrupt test (intc_test.h, intc_hart.c). Sets the
 * priority and trigger type of every source, clears the acknowledge words, starts the compute
 * harts of INTC_CMP_HARTS at INTC_CMP_ENTRY (bring-up: maps segment 8 first) and runs the common
 * hart code as target 0. After its own timer interrupt it waits for every compute hart's timer
 * marker and sends the second software interrupt to each hart (itself included), checking that
 * each one counted it. Returns 0 when every check held. */
#include "idscp_sw.h"
#include "idscp_drv.h"
#include "intc_test.h"

#define CMP_ENTRY INTC_CMP_ENTRY
#define SEG8_VALUE (0x008u | IDSCP_SEG_CACHEABLE | IDSCP_SEG_CMP_ENABLE)
#define MAX_POLLS 200000u
#define FIRST_CMP_HART 1u

unsigned intc_hart_run(unsigned h, int (*between)(void));

static int wait_word(volatile unsigned *w, unsigned value) {
  unsigned n;
  for (n = 0; n < MAX_POLLS; n++) {
    if (*w == value) return 1;
  }
  return 0;
}

/* Called by the common hart code after the control core's timer interrupt: waits for every
 * compute hart's timer marker, then sends each hart (the control core last) its second
 * software interrupt and waits until the hart counted it. */
static int msi_round(void) {
  unsigned h;
  for (h = FIRST_CMP_HART; h < INTC_NUM_TARGETS; h++) {
    if (!wait_word(&IDSCP_MARK(h), INTC_MARK_TIMER_DONE)) return 0;
  }
  for (h = FIRST_CMP_HART; h <= INTC_NUM_TARGETS; h++) {
    unsigned t = (h == INTC_NUM_TARGETS) ? 0u : h;
    idscp_timer_set_msip(t, 1);
    if (!wait_word(&IDSCP_MBOX_AUX(t), INTC_MSI_END)) return 0;
  }
  return 1;
}

int main(void) {
  unsigned s;
  unsigned h;
  unsigned f;
#ifdef INTC_BRINGUP_MIN
  IDSCP_SEG(8) = SEG8_VALUE;
  if (IDSCP_SEG(8) != SEG8_VALUE) return 0x20;
#endif
  for (s = 0; s < INTC_NUM_SOURCES; s++) {
    idscp_intc_set_prio(s, 0);
    idscp_intc_set_edge(s, INTC_IS_EDGE(s));
    idscp_intc_set_prio(s, INTC_PRIO(s));
    IDSCP_REG32(INTC_ACK_BASE + 4u * s) = 0;
  }
  for (h = FIRST_CMP_HART; h < INTC_NUM_TARGETS; h++) {
    IDSCP_MBOX_DONE(h) = 0;
    IDSCP_MBOX_RESULT(h) = 0;
    IDSCP_MBOX_EXIT(h) = 0;
    IDSCP_MBOX_AUX(h) = 0;
    IDSCP_MARK(h) = 0;
    idscp_rc_set_restart_pc(h, CMP_ENTRY);
  }
  IDSCP_MBOX_AUX(0) = 0;
  idscp_rc_set_run(INTC_CMP_HARTS);
  f = intc_hart_run(0, msi_round);
  if (f) return (int)(0x10u | f);
  return 0;
}
