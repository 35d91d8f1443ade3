/* intc_thresh.c: programs of the interrupt-controller threshold test (top_intc_thresh), built
 * twice: with INTC_THRESH_CC as the control-core firmware intc_thresh_cc, without it as the
 * compute program intc_thresh_cmp of hart 1 (code in cacheable external memory, so that the
 * bring-up configuration runs it too).
 * The control core maps segment 8, makes the four test sources edge triggered (priority 0
 * while EDGE changes), gives them their priorities (PRIO is read only for compute harts) and
 * starts hart 1. Hart 1 programs its own target block (enables, T_THRESHOLD), asks the testbench
 * for edges on the sources (IDSCP_MBOX_AUX(1) = (sequence << REQ_SEQ_SHIFT) | source mask; the
 * bench pulses those inputs together) and checks, with interrupts off unless a step says
 * otherwise (rules of doc/units/intc.rst, Delivery and claim: a source is delivered only when
 * PRIO[s] > T_THRESHOLD[t]; the claim returns the candidate of the highest priority, the lowest
 * index on a tie, or 0 with valid clear):
 * 1. threshold 4: A (priority 2) and B (4, at the threshold) pending, meip low, claim 0;
 * 2. C (6) raises meip; claims return C, then 0 (A and B are still masked);
 * 3. threshold 3 delivers B (claim B, then 0), threshold 1 delivers A;
 * 4. threshold 0, D (4) raises meip; threshold 5 masks it (meip falls, claim 0, D still
 *    pending); threshold 3 delivers it again;
 * 5. threshold 3, A, B, C and D together, interrupts on: the handler claims and completes
 *    C, B, D (D after B: equal priority, higher index) and leaves A; threshold 0 delivers A.
 * The step markers (IDSCP_MARK(1)) let the testbench measure the latencies of the chapter.
 * RESULT(1) = the CRC32 check value and DONE(1) = done magic when every check held; otherwise
 * RESULT(1) holds the number of the failed check. */
#include "idscp_sw.h"
#include "idscp_drv.h"

#define HART 1u
#define SRC_A 3u
#define SRC_B 4u
#define SRC_C 6u
#define SRC_D 9u
#define PRIO_A 2u
#define PRIO_B 4u
#define PRIO_C 6u
#define PRIO_D 4u
#define BIT(s) (1u << (s))
#define SRC_ALL (BIT(SRC_A) | BIT(SRC_B) | BIT(SRC_C) | BIT(SRC_D))

#ifdef INTC_THRESH_CC

#define CMP_ENTRY 0x80000000u
#define SEG8_VALUE (0x008u | IDSCP_SEG_CACHEABLE | IDSCP_SEG_CMP_ENABLE)

static void set_source(unsigned s, unsigned prio) {
  idscp_intc_set_prio(s, 0u);
  idscp_intc_set_edge(s, 1u);
  idscp_intc_set_prio(s, prio);
}

int main(void) {
  IDSCP_SEG(8) = SEG8_VALUE;
  if (IDSCP_SEG(8) != SEG8_VALUE) return 1;
  set_source(SRC_A, PRIO_A);
  set_source(SRC_B, PRIO_B);
  set_source(SRC_C, PRIO_C);
  set_source(SRC_D, PRIO_D);
  IDSCP_MBOX_DONE(HART) = 0;
  IDSCP_MBOX_RESULT(HART) = 0;
  IDSCP_MBOX_EXIT(HART) = 0;
  IDSCP_MBOX_AUX(HART) = 0;
  IDSCP_MARK(HART) = 0;
  idscp_rc_set_restart_pc(HART, CMP_ENTRY);
  idscp_rc_set_run(1u << HART);
  return 0;
}

#else

#define REQ_SEQ_SHIFT 16
#define MAX_POLLS 5000u
#define SETTLE_READS 8u /* PENDING reads: far longer than PENDING (c + 3) to meip (c + 5) */
#define MIP_MEIP (1u << IDSCP_MIP_MEIP_BIT)
#define CLAIM_OK(s) (IDSCP_INTC_T_CLAIM_VALID_MASK | (s))
#define LOG_MAX 8u
#define RESULT_FAIL_BASE 0xBAD00000u

#define STEP_MASKED 0x51u
#define STEP_INPUT 0x52u
#define STEP_LOWER 0x53u
#define STEP_RAISE 0x54u
#define STEP_ORDER 0x55u
#define STEP_END 0x5Fu

static volatile unsigned req_seq;
static volatile unsigned claim_log[LOG_MAX];
static volatile unsigned claim_n;
static volatile unsigned bad_trap;

void __attribute__((interrupt("machine"), aligned(4))) thresh_trap(void) {
  unsigned cause = IDSCP_CSR_READ(mcause);
  unsigned c;
  if (cause != (IDSCP_MCAUSE_INTERRUPT_MASK | IDSCP_MIP_MEIP_BIT)) {
    bad_trap = cause | 1u;
    if (cause & IDSCP_MCAUSE_INTERRUPT_MASK) {
      IDSCP_CSR_WRITE(mie, 0u);
    } else {
      unsigned epc = IDSCP_CSR_READ(mepc);
      unsigned short half = *(volatile unsigned short *)epc;
      IDSCP_CSR_WRITE(mepc, epc + (((half & 3u) == 3u) ? 4u : 2u));
    }
    return;
  }
  /* Claim until the claim returns valid clear (a claim in the two cycles after the previous
   * one's effect may be spurious: it returns 0 and ends the loop). */
  while ((c = idscp_intc_claim(HART)) & IDSCP_INTC_T_CLAIM_VALID_MASK) {
    unsigned s = c & IDSCP_INTC_T_CLAIM_SRC_MASK;
    unsigned n = claim_n;
    if (n < LOG_MAX) claim_log[n] = s;
    claim_n = n + 1u;
    idscp_intc_complete(HART, s);
  }
}

static void mark(unsigned step) {
  IDSCP_MARK(HART) = step;
  idscp_fence();
}

/* Edges on the sources of mask (the testbench drives them on seeing this store). */
static void request(unsigned mask) {
  unsigned seq = req_seq + 1u;
  req_seq = seq;
  IDSCP_MBOX_AUX(HART) = (seq << REQ_SEQ_SHIFT) | mask;
  idscp_fence();
}

static unsigned meip(void) { return (IDSCP_CSR_READ(mip) & MIP_MEIP) != 0u; }

static int wait_pending(unsigned mask) {
  unsigned i;
  for (i = 0; i < MAX_POLLS && (idscp_intc_pending(0) & mask) != mask; i++) {
  }
  return (idscp_intc_pending(0) & mask) == mask;
}

static int wait_meip(unsigned v) {
  unsigned i;
  for (i = 0; i < MAX_POLLS && meip() != v; i++) {
  }
  return meip() == v;
}

static int wait_claims(unsigned n) {
  unsigned i;
  for (i = 0; i < MAX_POLLS && claim_n < n; i++) {
  }
  return claim_n == n;
}

static void settle(void) {
  unsigned i;
  for (i = 0; i < SETTLE_READS; i++) (void)idscp_intc_pending(0);
}

static int steps(void) {
  idscp_intc_set_threshold(HART, 4u);
  idscp_intc_set_enables(HART, SRC_ALL, 0u);
  IDSCP_CSR_WRITE(mtvec, (unsigned)thresh_trap);
  IDSCP_CSR_WRITE(mie, MIP_MEIP);
  /* 1. At and below the threshold: pending, not delivered. */
  mark(STEP_MASKED);
  request(BIT(SRC_A) | BIT(SRC_B));
  if (!wait_pending(BIT(SRC_A) | BIT(SRC_B))) return 10;
  settle();
  if (meip()) return 11;
  if (idscp_intc_claim(HART) != 0u) return 12;
  if ((idscp_intc_pending(0) & SRC_ALL) != (BIT(SRC_A) | BIT(SRC_B))) return 13;
  if (meip()) return 14;
  /* 2. Above the threshold: delivered. */
  mark(STEP_INPUT);
  request(BIT(SRC_C));
  if (!wait_meip(1u)) return 20;
  if (idscp_intc_claim(HART) != CLAIM_OK(SRC_C)) return 21;
  if (idscp_intc_claim(HART) != 0u) return 22;
  idscp_intc_complete(HART, SRC_C);
  if (!wait_meip(0u)) return 23;
  /* 3. Lowering the threshold delivers the pending sources, one level at a time. */
  mark(STEP_LOWER);
  idscp_intc_set_threshold(HART, 3u);
  if (!wait_meip(1u)) return 30;
  if (idscp_intc_claim(HART) != CLAIM_OK(SRC_B)) return 31;
  if (idscp_intc_claim(HART) != 0u) return 32;
  idscp_intc_complete(HART, SRC_B);
  if (!wait_meip(0u)) return 33;
  idscp_intc_set_threshold(HART, 1u);
  if (!wait_meip(1u)) return 34;
  if (idscp_intc_claim(HART) != CLAIM_OK(SRC_A)) return 35;
  idscp_intc_complete(HART, SRC_A);
  if (!wait_meip(0u)) return 36;
  if ((idscp_intc_pending(0) & SRC_ALL) != 0u) return 37;
  /* 4. Raising the threshold masks a pending source. */
  mark(STEP_RAISE);
  idscp_intc_set_threshold(HART, 0u);
  request(BIT(SRC_D));
  if (!wait_meip(1u)) return 40;
  idscp_intc_set_threshold(HART, 5u);
  if (!wait_meip(0u)) return 41;
  if (idscp_intc_claim(HART) != 0u) return 42;
  if ((idscp_intc_pending(0) & SRC_ALL) != BIT(SRC_D)) return 43;
  idscp_intc_set_threshold(HART, 3u);
  if (!wait_meip(1u)) return 44;
  if (idscp_intc_claim(HART) != CLAIM_OK(SRC_D)) return 45;
  idscp_intc_complete(HART, SRC_D);
  if (!wait_meip(0u)) return 46;
  /* 5. Claim order in the handler; the source below the threshold stays pending. */
  mark(STEP_ORDER);
  request(SRC_ALL);
  if (!wait_pending(SRC_ALL)) return 50;
  claim_n = 0;
  idscp_irq_global_enable();
  if (!wait_claims(3u)) return 51;
  idscp_irq_global_disable();
  settle();
  if (claim_n != 3u) return 52;
  if (claim_log[0] != SRC_C || claim_log[1] != SRC_B || claim_log[2] != SRC_D) return 53;
  if ((idscp_intc_pending(0) & SRC_ALL) != BIT(SRC_A)) return 54;
  if (!wait_meip(0u)) return 55;
  idscp_irq_global_enable();
  idscp_intc_set_threshold(HART, 0u);
  if (!wait_claims(4u)) return 56;
  idscp_irq_global_disable();
  if (claim_log[3] != SRC_A) return 57;
  if (!wait_meip(0u)) return 58;
  if ((idscp_intc_pending(0) & SRC_ALL) != 0u) return 59;
  if (bad_trap != 0u) return 60;
  mark(STEP_END);
  return 0;
}

int main(void) {
  int f = steps();
  idscp_irq_global_disable();
  IDSCP_MBOX_RESULT(HART) = f ? (RESULT_FAIL_BASE | (unsigned)f) : IDSCP_CRC32_CHECK;
  IDSCP_MBOX_DONE(HART) = IDSCP_DONE_MAGIC;
  return f != 0;
}

#endif
