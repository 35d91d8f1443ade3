/* idscp_drv.c: register sequences of the Idaho-SCP driver (see idscp_drv.h). */
#include "idscp_drv.h"

/* Without a clear a record changes at most five times, so the two B_STATUS reads agree after at
 * most six passes; the bound only guards against a record cleared and refilled meanwhile. */
#define IDSCP_EMU_READ_PASSES 8u

unsigned idscp_emu_read(unsigned bank, idscp_err_record_t *rec) {
  unsigned s = IDSCP_REG(IDSCP_EMU_BASE, IDSCP_EMU_B_STATUS(bank));
  unsigned pass;
  for (pass = 0; pass < IDSCP_EMU_READ_PASSES; pass++) {
    unsigned again;
    rec->addr = IDSCP_REG(IDSCP_EMU_BASE, IDSCP_EMU_B_ADDR(bank));
    rec->syndrome =
        IDSCP_REG(IDSCP_EMU_BASE, IDSCP_EMU_B_SYNDROME(bank)) & IDSCP_EMU_B_SYNDROME_MASK;
    again = IDSCP_REG(IDSCP_EMU_BASE, IDSCP_EMU_B_STATUS(bank));
    if (again == s) break;
    s = again;
  }
  rec->status = s;
  rec->valid = (s & IDSCP_EMU_B_STATUS_VALID_MASK) >> IDSCP_EMU_B_STATUS_VALID_SHIFT;
  rec->sev = (s & IDSCP_EMU_B_STATUS_SEV_MASK) >> IDSCP_EMU_B_STATUS_SEV_SHIFT;
  rec->src = (s & IDSCP_EMU_B_STATUS_SRC_MASK) >> IDSCP_EMU_B_STATUS_SRC_SHIFT;
  rec->hart = (s & IDSCP_EMU_B_STATUS_HART_MASK) >> IDSCP_EMU_B_STATUS_HART_SHIFT;
  rec->overflow = (s & IDSCP_EMU_B_STATUS_OVERFLOW_MASK) >> IDSCP_EMU_B_STATUS_OVERFLOW_SHIFT;
  rec->seq = (s & IDSCP_EMU_B_STATUS_SEQ_MASK) >> IDSCP_EMU_B_STATUS_SEQ_SHIFT;
  return rec->valid;
}

unsigned idscp_emu_take(unsigned bank, idscp_err_record_t *rec) {
  idscp_emu_read(bank, rec);
  if (rec->valid || rec->overflow) idscp_emu_clear_rec(bank, rec);
  return rec->valid;
}

void idscp_ctq_push_n(const unsigned *words, unsigned n) {
  volatile unsigned *push = &IDSCP_REG(IDSCP_CTQ_BASE, IDSCP_CTQ_PUSH);
  unsigned i = 0;
  for (; i + 4u <= n; i += 4u) {
    unsigned w0 = words[i];
    unsigned w1 = words[i + 1u];
    unsigned w2 = words[i + 2u];
    unsigned w3 = words[i + 3u];
    *push = w0;
    *push = w1;
    *push = w2;
    *push = w3;
  }
  for (; i < n; i++) *push = words[i];
}

unsigned idscp_ctq_wait_done(unsigned max_polls) {
  unsigned i;
  for (i = 0; i < max_polls; i++) {
    if (idscp_ctq_status() & IDSCP_CTQ_STATUS_DONE_MASK) return 1u;
  }
  return 0u;
}

unsigned idscp_rc_wait_done(unsigned mask, unsigned max_polls) {
  unsigned i;
  unsigned done_bits = mask << IDSCP_RC_EVENT_DONE_SHIFT;
  unsigned timeout_bits = mask << IDSCP_RC_EVENT_TIMEOUT_SHIFT;
  for (i = 0; i < max_polls; i++) {
    unsigned ev = idscp_rc_event();
    if ((ev & done_bits) == done_bits) {
      idscp_rc_clear_event(done_bits);
      return (ev & timeout_bits) == 0u;
    }
  }
  return 0u;
}

unsigned idscp_rc_restart_harts(unsigned mask, unsigned pc, unsigned max_polls) {
  unsigned h;
  for (h = 1; h <= IDSCP_MAX_CMP_HARTS; h++) {
    if ((mask >> h) & 1u) idscp_rc_set_restart_pc(h, pc);
  }
  idscp_rc_clear_event(mask << IDSCP_RC_EVENT_DONE_SHIFT);
  idscp_rc_restart(mask);
  return idscp_rc_wait_done(mask, max_polls);
}

void idscp_wdt_configure(unsigned stage1, unsigned stage2, unsigned monitor, unsigned lock) {
  IDSCP_REG(IDSCP_WDT_BASE, IDSCP_WDT_STAGE1) = stage1;
  IDSCP_REG(IDSCP_WDT_BASE, IDSCP_WDT_STAGE2) = stage2;
  IDSCP_REG(IDSCP_WDT_BASE, IDSCP_WDT_MONITOR) = monitor;
  idscp_wdt_kick();
  IDSCP_REG(IDSCP_WDT_BASE, IDSCP_WDT_CTRL) =
      IDSCP_WDT_CTRL_ENABLE_MASK | (lock ? IDSCP_WDT_CTRL_LOCK_MASK : 0u);
}

unsigned idscp_wdt_reset_cause_take(void) {
  unsigned cause = IDSCP_REG(IDSCP_WDT_BASE, IDSCP_WDT_RESET_CAUSE);
  /* Write one to clear: the value read clears its own bits, and any 1 in the count field
   * clears the count. */
  IDSCP_REG(IDSCP_WDT_BASE, IDSCP_WDT_RESET_CAUSE) = cause;
  return cause;
}

void idscp_intc_set_edge(unsigned src, unsigned edge) {
  volatile unsigned *r = &IDSCP_REG(IDSCP_INTC_BASE,
                                    IDSCP_INTC_EDGE(src / IDSCP_INTC_SOURCES_PER_WORD));
  unsigned bit = 1u << (src % IDSCP_INTC_SOURCES_PER_WORD);
  *r = edge ? (*r | bit) : (*r & ~bit);
}

static volatile unsigned *intc_enable_reg(unsigned target, unsigned src) {
  return (src < IDSCP_INTC_SOURCES_PER_WORD)
             ? &IDSCP_REG(IDSCP_INTC_BASE, IDSCP_INTC_T_ENABLE_LO(target))
             : &IDSCP_REG(IDSCP_INTC_BASE, IDSCP_INTC_T_ENABLE_HI(target));
}

void idscp_intc_enable(unsigned target, unsigned src) {
  volatile unsigned *r = intc_enable_reg(target, src);
  *r = *r | (1u << (src % IDSCP_INTC_SOURCES_PER_WORD));
}

void idscp_intc_disable(unsigned target, unsigned src) {
  volatile unsigned *r = intc_enable_reg(target, src);
  *r = *r & ~(1u << (src % IDSCP_INTC_SOURCES_PER_WORD));
}

unsigned long long idscp_timer_mtime(void) {
  unsigned hi;
  unsigned lo;
  unsigned hi2;
  /* Read high, low, high again: a carry between the reads shows as a changed high word. */
  do {
    hi = IDSCP_REG(IDSCP_TIMER_BASE, IDSCP_TIMER_MTIME_HI);
    lo = IDSCP_REG(IDSCP_TIMER_BASE, IDSCP_TIMER_MTIME_LO);
    hi2 = IDSCP_REG(IDSCP_TIMER_BASE, IDSCP_TIMER_MTIME_HI);
  } while (hi != hi2);
  return ((unsigned long long)hi << 32) | lo;
}

void idscp_timer_set_cmp(unsigned hart, unsigned long long cmp) {
  IDSCP_REG(IDSCP_TIMER_BASE, IDSCP_TIMER_MTIMECMP_HI(hart)) = 0xFFFFFFFFu;
  IDSCP_REG(IDSCP_TIMER_BASE, IDSCP_TIMER_MTIMECMP_LO(hart)) = (unsigned)cmp;
  IDSCP_REG(IDSCP_TIMER_BASE, IDSCP_TIMER_MTIMECMP_HI(hart)) = (unsigned)(cmp >> 32);
}
