/* ctq_cmp.c: checks of the context-queue test on compute harts 1..CTQ_LAST_HART (ctq_test.h,
 * ctq_cmp.S).
 * Phase A: ctq_main marks CTQ_MARK_READY and waits for the broadcast in the driver's
 *   idscp_ctq_restore (a blocking pop once the hart is a destination), which loads the broadcast
 *   context and resumes at ctq_resume, which calls ctq_resume_c: every register must hold its
 *   context word. Built with CTQ_BROADCAST_ONLY (the placement runs of top_ctq) the hart ends
 *   there with its verdict.
 * Phase B (abort): hart 1 waits until its first word is available and pops the CTQ_B_WORDS
 *   pushed words, marks CTQ_MARK_B_HALF and pops once more (the pop waits; the control core then
 *   aborts: the waiting pop must fault). The other harts wait for the abort flag, read their
 *   CTQ_STATUS (not a destination, aborted) and pop once (a fault). Each fault must be a load
 *   access fault with mtval = the pop address; the handler skips the load. The first push of
 *   the transfer raised every destination's hand-over interrupt; hart 1's first pop cleared its
 *   own, the abort the others' (the context-queue chapter, Hand-over interrupt): after the abort
 *   each hart enables the interrupt (mie bit 16, mstatus.MIE) for a few cycles before its pop
 *   (hart 1 after its faulting pop) and must find mip bit 16 clear and take no interrupt.
 * Phase C (restart): the control core restarts the hart at ctq_load_entry, which waits with the
 *   hand-over interrupt (ctq_cmp.S), and sends it its own context; the interrupt loads it and
 *   the hart resumes with every register at its context word.
 * The hart's verdict: RESULT(h) = the CRC32 check value and DONE(h) = done magic when every
 * check held (else RESULT(h) = 0xBAD00000 | the failed checks). */
#include "idscp_sw.h"
#include "idscp_drv.h"
#include "ctq_test.h"

#define RESULT_FAIL_BASE 0xBAD00000u
#define POP_ADDR (IDSCP_FAST_PAGE_BASE + IDSCP_FP_CTQ_POP)
#define FP_STATUS_AVAIL_MASK 0xFFu
#define FP_STATUS_DEST_MASK 0x100u
#define FP_STATUS_ABORTED_MASK 0x200u
#define PHASE_BROADCAST 0u
#define PHASE_RESTART 1u
#define SAVE_WORDS (1u << (CTQ_SAVE_BYTES_LOG2 - 2))
#define HANDOVER_OPEN_READS 8u

extern void ctq_resume(void);
extern void ctq_load_entry(void);

/* Register save areas (ctq_cmp.S stores x1..x31 at words 1..31 of its hart's area). */
volatile unsigned ctq_save[CTQ_LAST_HART + 1u][SAVE_WORDS]
    __attribute__((aligned(1u << CTQ_SAVE_BYTES_LOG2)));
/* Resumes so far and failed checks, per hart (ctq_cmp.S clears no .bss: they survive a
 * restart). */
volatile unsigned resumes[CTQ_LAST_HART + 1u] = {0};
volatile unsigned fails[CTQ_LAST_HART + 1u] = {0};
volatile unsigned trap_count[CTQ_LAST_HART + 1u] = {0};
volatile unsigned trap_cause[CTQ_LAST_HART + 1u] = {0};
volatile unsigned trap_tval[CTQ_LAST_HART + 1u] = {0};
volatile unsigned half_words[CTQ_B_WORDS];

/* Exceptions of phase B: record cause and mtval, skip the faulting (32-bit) load. */
void __attribute__((interrupt("machine"), aligned(4))) ctq_exc_handler(void) {
  unsigned h = idscp_hart_id();
  unsigned epc = IDSCP_CSR_READ(mepc);
  unsigned short half = *(volatile unsigned short *)epc;
  trap_cause[h] = IDSCP_CSR_READ(mcause);
  trap_tval[h] = IDSCP_CSR_READ(mtval);
  epc += ((half & 3u) == 3u) ? 4u : 2u;
  IDSCP_CSR_WRITE(mepc, epc);
  trap_count[h] = trap_count[h] + 1u;
}

static unsigned check_context(unsigned h, unsigned seed, unsigned hart_part) {
  unsigned i;
  for (i = 1; i < CTQ_CTX_WORDS; i++) {
    if (ctq_save[h][i] != ctq_ctx_value(seed, hart_part, i)) return 1u;
  }
  return 0u;
}

int ctq_main(unsigned h) {
  IDSCP_MARK(h) = CTQ_MARK_READY;
  /* The broadcast context resumes elsewhere (ctq_resume). */
  idscp_ctq_restore();
}

static unsigned handover_dropped(void);

static void phase_abort(unsigned h) {
  unsigned f = 0;
  unsigned st;
  unsigned i;
  unsigned before = trap_count[h];
  if (h == CTQ_FIRST_HART) {
    /* Wait for the transfer (a pop before CONFIG would be an error). */
    do {
      st = idscp_fp_ctq_avail();
    } while ((st & FP_STATUS_AVAIL_MASK) == 0u);
    for (i = 0; i < CTQ_B_WORDS; i++) half_words[i] = idscp_fp_ctq_pop();
    IDSCP_MARK(h) = CTQ_MARK_B_HALF;
    (void)idscp_fp_ctq_pop();
    f |= handover_dropped();
    for (i = 0; i < CTQ_B_WORDS; i++) {
      unsigned exp = (i == 0u) ? CTQ_RESUME_PC : ctq_ctx_value(CTQ_SEED_B, 0, i);
      if (half_words[i] != exp) f |= CTQ_FAIL_B_WORDS;
    }
  } else {
    while (IDSCP_MBOX_AUX(0) != CTQ_ABORT_FLAG) {
    }
    st = idscp_fp_ctq_avail();
    if (st != FP_STATUS_ABORTED_MASK) f |= CTQ_FAIL_B_AVAIL;
    f |= handover_dropped();
    (void)idscp_fp_ctq_pop();
  }
  if (trap_count[h] != before + 1u) f |= CTQ_FAIL_B_TRAPS;
  if (trap_cause[h] != IDSCP_CAUSE_LOAD_ACCESS) f |= CTQ_FAIL_B_CAUSE;
  if (trap_tval[h] != POP_ADDR) f |= CTQ_FAIL_B_TVAL;
  fails[h] = fails[h] | f;
}

/* The hart's verdict in its mailbox words; returns 1 when a check failed. */
static int verdict(unsigned h) {
  IDSCP_MBOX_RESULT(h) = fails[h] ? (RESULT_FAIL_BASE | fails[h]) : IDSCP_CRC32_CHECK;
  IDSCP_MBOX_DONE(h) = IDSCP_DONE_MAGIC;
  return fails[h] != 0u;
}

/* Called at the resume PC with the context's registers in ctq_save[h]. */
int ctq_resume_c(unsigned h) {
  unsigned r = resumes[h];
  resumes[h] = r + 1u;
  if (r == PHASE_BROADCAST) {
    if (check_context(h, CTQ_SEED_A, 0)) fails[h] = fails[h] | CTQ_FAIL_A_VALUE;
    IDSCP_MARK(h) = CTQ_MARK_A_DONE;
#ifdef CTQ_BROADCAST_ONLY
    return verdict(h);
#endif
    IDSCP_CSR_WRITE(mtvec, (unsigned)ctq_exc_handler);
    phase_abort(h);
    IDSCP_MARK(h) = CTQ_MARK_B_DONE;
    /* The control core restarts this hart (phase C). */
    for (;;) idscp_wfi();
  }
  if (r != PHASE_RESTART) fails[h] = fails[h] | CTQ_FAIL_PHASE;
  if (check_context(h, CTQ_SEED_C, h)) fails[h] = fails[h] | CTQ_FAIL_C_VALUE;
  IDSCP_MARK(h) = CTQ_MARK_C_DONE;
  return verdict(h);
}

/* Trap vector while the hand-over interrupt is enabled after the abort (not expected to be
 * taken: it fails the trap count and cause checks of phase B): records the cause, masks every
 * interrupt and returns to the interrupted instruction. */
void __attribute__((interrupt("machine"), aligned(4))) ctq_b_irq_handler(void) {
  unsigned h = idscp_hart_id();
  trap_cause[h] = IDSCP_CSR_READ(mcause);
  trap_tval[h] = IDSCP_CSR_READ(mtval);
  IDSCP_CSR_WRITE(mie, 0u);
  trap_count[h] = trap_count[h] + 1u;
}

/* After the abort: the hand-over interrupt, enabled for HANDOVER_OPEN_READS reads of mip, must
 * be low (a pending one would be taken here, by ctq_b_irq_handler). */
static unsigned handover_dropped(void) {
  unsigned pend = 0;
  unsigned i;
  IDSCP_CSR_WRITE(mtvec, (unsigned)ctq_b_irq_handler);
  IDSCP_CSR_WRITE(mie, IDSCP_MIP_LOCAL(IDSCP_CMP_LOCAL_CTQ));
  idscp_irq_global_enable();
  for (i = 0; i < HANDOVER_OPEN_READS; i++) pend |= IDSCP_CSR_READ(mip);
  idscp_irq_global_disable();
  IDSCP_CSR_WRITE(mie, 0u);
  IDSCP_CSR_WRITE(mtvec, (unsigned)ctq_exc_handler);
  return (pend & IDSCP_MIP_LOCAL(IDSCP_CMP_LOCAL_CTQ)) ? CTQ_FAIL_B_IRQ : 0u;
}
