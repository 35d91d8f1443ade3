/* lrsc_cmp.c: LR.W / SC.W with traps between them, on every started compute hart at once (build
 * with CMP_HARTS, see crt0_cmp.S; code in cacheable external memory). Every hart uses its own
 * reservation granules (one DTCM word per case) in its block LRSC_BLOCK(h). Each case writes the
 * granule with a plain store, takes the reservation with LR.W, does one thing, then runs SC.W to
 * the granule and records the SC result and the granule's value in the hart's result slots, which
 * the testbench reads back and compares with the values that the specification gives (a trap of
 * the hart, a write to the granule by any hart or port, or an SC of the hart clears the
 * reservation; a store to another granule or a read does not). The hart checks the same values
 * itself: a case that differs sets its bit in the hart's failure mask (the exit verdict) and its
 * RESULT word is not the CRC32 check value.
 * LRSC_PART 1 (compared with the instruction-set simulator as well): the control case and the
 * synchronous traps (ECALL, illegal 32-bit and 16-bit encodings, EBREAK, misaligned load, store
 * and LR, load access fault), a store to the neighbouring word, a load of the granule, an SC to
 * another word. LRSC_PART 2 (reference model only): stores of the hart to the granule (word and
 * byte), its software and timer interrupts, a store of the preceding hart to the granule, traps
 * and interrupts of other harts while the hart holds its reservation, and a word store, a byte
 * store and a software interrupt by the control core (lrsc_cc.c), requested through the
 * hart's request word LRSC_REQ(h). Harts synchronise through their step words LRSC_STEP(h) in
 * the mailbox page.
 * The testbench (dv/unit/top_lrsc) holds the same numbers. */
#include "idscp_sw.h"
#include "idscp_drv.h"

#ifndef CMP_HARTS
#error "CMP_HARTS (mask of the started compute harts) is not defined"
#endif
#ifndef LRSC_PART
#error "LRSC_PART (1 or 2) is not defined"
#endif

/* Block of hart h: granule of case c at + 8c (the next word is its neighbour), result slots of
 * case c at + 0x80 + 8c (SC result, granule value after the SC), trap counters at the end. */
#define LRSC_BLOCK(h) (0x00100000u + 0x100u * ((h) - 1u))
#define LRSC_GRAN(h, c) ((volatile unsigned *)(LRSC_BLOCK(h) + 8u * (c)))
#define LRSC_RES_RD(h, c) IDSCP_REG32(LRSC_BLOCK(h) + 0x80u + 8u * (c))
#define LRSC_RES_VAL(h, c) IDSCP_REG32(LRSC_BLOCK(h) + 0x84u + 8u * (c))
#define LRSC_EXC_COUNT(h) IDSCP_REG32(LRSC_BLOCK(h) + 0xF0u)
#define LRSC_EXC_CAUSE(h) IDSCP_REG32(LRSC_BLOCK(h) + 0xF4u)
#define LRSC_IRQ_COUNT(h) IDSCP_REG32(LRSC_BLOCK(h) + 0xF8u)
#define LRSC_IRQ_CAUSE(h) IDSCP_REG32(LRSC_BLOCK(h) + 0xFCu)

/* Mailbox page: step word of agent h (0 = control core), request word of compute hart h. */
#define LRSC_STEP(h) IDSCP_REG32(IDSCP_MBOX_BASE + 0xE0u + 4u * (h))
#define LRSC_REQ(h) IDSCP_REG32(IDSCP_MBOX_BASE + 0x40u + 4u * (h))
/* Request codes (low two bits of the request word, the granule address above). */
#define LRSC_REQ_WORD 1u /* control core: word store of ~address to the granule */
#define LRSC_REQ_BYTE 2u /* control core: byte store of LRSC_CC_BYTE to byte 2 of the granule */
#define LRSC_REQ_MSIP 3u /* control core: MSIP of the hart set */
#define LRSC_CC_BYTE 0xCCu

/* Values: the granule's value before the LR, the SC data, a store of the hart itself, a byte
 * stored into byte 1, a store of hart q to the granule of hart h. */
#define LRSC_INIT(h, c) (0x5A000011u | ((h) << 16) | ((c) << 8))
#define LRSC_DATA(h, c) (0xA5000022u | ((h) << 16) | ((c) << 8))
#define LRSC_OWN(h, c) (0x3C000033u | ((h) << 16) | ((c) << 8))
#define LRSC_OWN_BYTE 0x44u
#define LRSC_OTHER(q, h) (0xC3000055u | ((q) << 16) | ((h) << 8))
#define LRSC_NEIGHBOUR(h, c) (0x66000077u | ((h) << 16) | ((c) << 8))

/* Address that no block decodes (access fault). */
#define LRSC_HOLE 0x00300000u
/* Timer interrupt: the compare lies this many ticks ahead of mtime. */
#define LRSC_TIMER_AHEAD 40u

#define MCAUSE_IRQ(code) (IDSCP_MCAUSE_INTERRUPT_MASK | (code))
#define EXC_ILLEGAL 2u
#define EXC_BREAKPOINT 3u
#define EXC_LOAD_MISALIGNED 4u
#define EXC_LOAD_ACCESS 5u
#define EXC_STORE_MISALIGNED 6u
#define EXC_ECALL_M 11u

static inline unsigned lr_w(volatile unsigned *a) {
  unsigned v;
  __asm__ volatile("lr.w %0, (%1)" : "=r"(v) : "r"(a) : "memory");
  return v;
}

static inline unsigned sc_w(volatile unsigned *a, unsigned d) {
  unsigned r;
  __asm__ volatile("sc.w %0, %2, (%1)" : "=&r"(r) : "r"(a), "r"(d) : "memory");
  return r;
}

/* Exceptions: count, cause, return past the instruction (2 or 4 bytes). Interrupts: the
 * software interrupt clears MSIP, the timer interrupt disarms the compare; each waits until its
 * line has fallen so that MRET does not take it again. */
void __attribute__((interrupt("machine"), aligned(4))) lrsc_trap(void) {
  unsigned h = idscp_hart_id();
  unsigned cause = IDSCP_CSR_READ(mcause);
  if (cause & IDSCP_MCAUSE_INTERRUPT_MASK) {
    unsigned code = cause & IDSCP_MCAUSE_CODE_MASK;
    unsigned line = 1u << code;
    if (code == IDSCP_MIP_MSIP_BIT) idscp_timer_set_msip(h, 0);
    else if (code == IDSCP_MIP_MTIP_BIT) idscp_timer_set_cmp(h, ~0ull);
    else line = 0;
    while (IDSCP_CSR_READ(mip) & line) {
    }
    LRSC_IRQ_COUNT(h) = LRSC_IRQ_COUNT(h) + 1u;
    LRSC_IRQ_CAUSE(h) = cause;
  } else {
    unsigned epc = IDSCP_CSR_READ(mepc);
    unsigned parcel = *(volatile unsigned short *)epc;
    IDSCP_CSR_WRITE(mepc, epc + (((parcel & 3u) == 3u) ? 4u : 2u));
    LRSC_EXC_COUNT(h) = LRSC_EXC_COUNT(h) + 1u;
    LRSC_EXC_CAUSE(h) = cause;
  }
}

/* Result of case c: SC result rd and the granule's value; 0 when both are as expected (rd 0 for
 * a success, non-zero for a failure), else the case's failure bit. */
static unsigned record(unsigned h, unsigned c, unsigned rd, unsigned ok, unsigned val) {
  unsigned now = *LRSC_GRAN(h, c);
  LRSC_RES_RD(h, c) = rd;
  LRSC_RES_VAL(h, c) = now;
  if ((ok ? (rd != 0u) : (rd == 0u)) || now != val) return 1u << c;
  return 0u;
}

/* Takes the reservation of case c (granule written first). */
static volatile unsigned *reserve(unsigned h, unsigned c) {
  volatile unsigned *g = LRSC_GRAN(h, c);
  *g = LRSC_INIT(h, c);
  (void)lr_w(g);
  return g;
}

/* 0 when exactly one exception with this cause was taken since the count was n. */
static unsigned one_exception(unsigned h, unsigned n, unsigned cause, unsigned c) {
  if (LRSC_EXC_COUNT(h) != n + 1u || LRSC_EXC_CAUSE(h) != cause) return 1u << c;
  return 0u;
}

/* Case c with a synchronous trap between LR and SC: the SC fails, the granule keeps its value. */
#define TRAP_CASE(c, cause, insn_asm)                                       \
  do {                                                                      \
    volatile unsigned *g_ = reserve(h, (c));                                \
    unsigned n_ = LRSC_EXC_COUNT(h);                                        \
    insn_asm;                                                               \
    fails |= one_exception(h, n_, (cause), (c));                            \
    fails |= record(h, (c), sc_w(g_, LRSC_DATA(h, (c))), 0u, LRSC_INIT(h, (c))); \
  } while (0)

#if LRSC_PART == 1
static unsigned run_cases(unsigned h) {
  unsigned fails = 0;
  volatile unsigned *g;
  unsigned t;
  /* 0: nothing between LR and SC: the SC succeeds and writes. */
  g = reserve(h, 0);
  fails |= record(h, 0, sc_w(g, LRSC_DATA(h, 0)), 1u, LRSC_DATA(h, 0));
  TRAP_CASE(1, EXC_ECALL_M, __asm__ volatile("ecall" ::: "memory"));
  /* custom-0 opcode: no such extension. */
  TRAP_CASE(2, EXC_ILLEGAL, __asm__ volatile(".4byte 0x0000000b" ::: "memory"));
  /* The all-zero 16-bit encoding is reserved. */
  TRAP_CASE(3, EXC_ILLEGAL, __asm__ volatile(".2byte 0x0000" ::: "memory"));
  TRAP_CASE(4, EXC_BREAKPOINT, __asm__ volatile("ebreak" ::: "memory"));
  TRAP_CASE(5, EXC_LOAD_MISALIGNED,
            __asm__ volatile("lw %0, 1(%1)" : "=r"(t) : "r"(g_) : "memory"));
  TRAP_CASE(6, EXC_STORE_MISALIGNED,
            __asm__ volatile("sw %0, 2(%1)" : : "r"(g_), "r"(g_) : "memory"));
  TRAP_CASE(7, EXC_LOAD_ACCESS,
            __asm__ volatile("lw %0, 0(%1)" : "=r"(t) : "r"(LRSC_HOLE) : "memory"));
  TRAP_CASE(8, EXC_LOAD_MISALIGNED,
            __asm__ volatile("lr.w %0, (%1)" : "=r"(t) : "r"((unsigned)g_ + 1u) : "memory"));
  /* 9: a store to the neighbouring word (another granule) keeps the reservation. */
  g = reserve(h, 9);
  g[1] = LRSC_NEIGHBOUR(h, 9);
  fails |= record(h, 9, sc_w(g, LRSC_DATA(h, 9)), 1u, LRSC_DATA(h, 9));
  if (g[1] != LRSC_NEIGHBOUR(h, 9)) fails |= 1u << 9;
  /* 10: a load of the granule keeps the reservation. */
  g = reserve(h, 10);
  if (*g != LRSC_INIT(h, 10)) fails |= 1u << 10;
  fails |= record(h, 10, sc_w(g, LRSC_DATA(h, 10)), 1u, LRSC_DATA(h, 10));
  /* 11: an SC to the neighbouring word fails (no reservation there) and writes nothing; 12:
   * it has cleared the reservation, so the SC to the granule fails as well. */
  LRSC_GRAN(h, 11)[0] = LRSC_NEIGHBOUR(h, 11);
  g = LRSC_GRAN(h, 12);
  *g = LRSC_INIT(h, 12);
  (void)lr_w(g);
  fails |= record(h, 11, sc_w(LRSC_GRAN(h, 11), LRSC_DATA(h, 11)), 0u, LRSC_NEIGHBOUR(h, 11));
  fails |= record(h, 12, sc_w(g, LRSC_DATA(h, 12)), 0u, LRSC_INIT(h, 12));
  if (LRSC_EXC_COUNT(h) != 8u || LRSC_IRQ_COUNT(h) != 0u) fails |= 1u << 13;
  return fails;
}
#else
/* Started harts in order: index of hart h, the next and the preceding started hart (cyclic). */
static unsigned hart_index(unsigned h) {
  unsigned i = 0;
  for (unsigned k = 1; k < h; k++) i += (CMP_HARTS >> k) & 1u;
  return i;
}

static unsigned next_hart(unsigned h) {
  for (unsigned k = h + 1u; k < 8u; k++)
    if ((CMP_HARTS >> k) & 1u) return k;
  for (unsigned k = 1; k < h; k++)
    if ((CMP_HARTS >> k) & 1u) return k;
  return h;
}

static unsigned prev_hart(unsigned h) {
  for (unsigned k = h - 1u; k >= 1u; k--)
    if ((CMP_HARTS >> k) & 1u) return k;
  for (unsigned k = 7u; k > h; k--)
    if ((CMP_HARTS >> k) & 1u) return k;
  return h;
}

static void wait_step(unsigned k, unsigned step) {
  while ((int)(LRSC_STEP(k) - step) < 0) {
  }
}

/* Publishes step and waits until every started hart has reached it. */
static void barrier(unsigned h, unsigned step) {
  LRSC_STEP(h) = step;
  for (unsigned k = 1; k < 8u; k++)
    if ((CMP_HARTS >> k) & 1u) wait_step(k, step);
}

/* Interrupts enabled until the interrupt count passes n. */
static void take_interrupt(unsigned h, unsigned n) {
  idscp_irq_global_enable();
  while (LRSC_IRQ_COUNT(h) == n) {
  }
  idscp_irq_global_disable();
}

/* 0 when exactly one interrupt with this cause was taken since the count was n. */
static unsigned one_interrupt(unsigned h, unsigned n, unsigned cause, unsigned c) {
  if (LRSC_IRQ_COUNT(h) != n + 1u || LRSC_IRQ_CAUSE(h) != cause) return 1u << c;
  return 0u;
}

/* Case c served by the control core: the request word carries the granule and the code; the
 * control core clears it when done. */
static void cc_request(unsigned h, volatile unsigned *g, unsigned code) {
  LRSC_REQ(h) = (unsigned)g | code;
  while (LRSC_REQ(h) != 0u) {
  }
}

static unsigned run_cases(unsigned h) {
  unsigned fails = 0;
  unsigned idx = hart_index(h);
  unsigned p = next_hart(h);
  unsigned q = prev_hart(h);
  unsigned exc0;
  unsigned irq0;
  unsigned n;
  volatile unsigned *g;
  IDSCP_CSR_WRITE(mie, (1u << IDSCP_MIP_MSIP_BIT) | (1u << IDSCP_MIP_MTIP_BIT));
  barrier(h, 1);
  /* 0: every hart at once, nothing between LR and SC: the SCs succeed. */
  g = reserve(h, 0);
  fails |= record(h, 0, sc_w(g, LRSC_DATA(h, 0)), 1u, LRSC_DATA(h, 0));
  barrier(h, 2);
  /* 1: a word store of the hart to the granule clears its reservation. */
  g = reserve(h, 1);
  *g = LRSC_OWN(h, 1);
  fails |= record(h, 1, sc_w(g, LRSC_DATA(h, 1)), 0u, LRSC_OWN(h, 1));
  /* 2: so does a byte store into the granule. */
  g = reserve(h, 2);
  ((volatile unsigned char *)g)[1] = LRSC_OWN_BYTE;
  fails |= record(h, 2, sc_w(g, LRSC_DATA(h, 2)), 0u,
                  (LRSC_INIT(h, 2) & ~0xFF00u) | (LRSC_OWN_BYTE << 8));
  /* 3: the hart's software interrupt (its own MSIP) between LR and SC. */
  g = reserve(h, 3);
  n = LRSC_IRQ_COUNT(h);
  idscp_timer_set_msip(h, 1);
  take_interrupt(h, n);
  fails |= one_interrupt(h, n, MCAUSE_IRQ(IDSCP_MIP_MSIP_BIT), 3);
  fails |= record(h, 3, sc_w(g, LRSC_DATA(h, 3)), 0u, LRSC_INIT(h, 3));
  /* 4: the hart's timer interrupt between LR and SC. */
  g = reserve(h, 4);
  n = LRSC_IRQ_COUNT(h);
  idscp_timer_set_cmp(h, idscp_timer_mtime() + LRSC_TIMER_AHEAD);
  take_interrupt(h, n);
  fails |= one_interrupt(h, n, MCAUSE_IRQ(IDSCP_MIP_MTIP_BIT), 4);
  fails |= record(h, 4, sc_w(g, LRSC_DATA(h, 4)), 0u, LRSC_INIT(h, 4));
  /* 5: every hart reserves its granule, stores to the next hart's granule once that hart holds
   * its reservation, and runs its SC after the preceding hart's store is acknowledged: each SC
   * fails, each granule holds the preceding hart's value. */
  g = reserve(h, 5);
  LRSC_STEP(h) = 3;
  wait_step(p, 3);
  *LRSC_GRAN(p, 5) = LRSC_OTHER(h, p);
  idscp_fence();
  LRSC_STEP(h) = 4;
  wait_step(q, 4);
  fails |= record(h, 5, sc_w(g, LRSC_DATA(h, 5)), 0u, LRSC_OTHER(q, h));
  /* 6: every hart holds a reservation; the harts of even index take an ECALL; then every hart
   * runs its SC: it fails on the harts that trapped only. */
  g = reserve(h, 6);
  exc0 = LRSC_EXC_COUNT(h);
  barrier(h, 5);
  if ((idx & 1u) == 0u) {
    __asm__ volatile("ecall" ::: "memory");
    fails |= one_exception(h, exc0, EXC_ECALL_M, 6);
  }
  barrier(h, 6);
  fails |= record(h, 6, sc_w(g, LRSC_DATA(h, 6)), idx & 1u,
                  (idx & 1u) ? LRSC_DATA(h, 6) : LRSC_INIT(h, 6));
  /* 7: the same with a software interrupt on the harts of odd index. */
  g = reserve(h, 7);
  irq0 = LRSC_IRQ_COUNT(h);
  barrier(h, 7);
  if (idx & 1u) {
    idscp_timer_set_msip(h, 1);
    take_interrupt(h, irq0);
    fails |= one_interrupt(h, irq0, MCAUSE_IRQ(IDSCP_MIP_MSIP_BIT), 7);
  }
  barrier(h, 8);
  fails |= record(h, 7, sc_w(g, LRSC_DATA(h, 7)), (idx & 1u) == 0u,
                  (idx & 1u) ? LRSC_INIT(h, 7) : LRSC_DATA(h, 7));
  /* 8: a word store of the control core to the granule. */
  g = reserve(h, 8);
  cc_request(h, g, LRSC_REQ_WORD);
  fails |= record(h, 8, sc_w(g, LRSC_DATA(h, 8)), 0u, ~(unsigned)g);
  /* 9: a byte store of the control core into the granule. */
  g = reserve(h, 9);
  cc_request(h, g, LRSC_REQ_BYTE);
  fails |= record(h, 9, sc_w(g, LRSC_DATA(h, 9)), 0u,
                  (LRSC_INIT(h, 9) & ~0xFF0000u) | (LRSC_CC_BYTE << 16));
  /* 10: a software interrupt raised by the control core. */
  g = reserve(h, 10);
  n = LRSC_IRQ_COUNT(h);
  idscp_irq_global_enable();
  cc_request(h, g, LRSC_REQ_MSIP);
  while (LRSC_IRQ_COUNT(h) == n) {
  }
  idscp_irq_global_disable();
  fails |= one_interrupt(h, n, MCAUSE_IRQ(IDSCP_MIP_MSIP_BIT), 10);
  fails |= record(h, 10, sc_w(g, LRSC_DATA(h, 10)), 0u, LRSC_INIT(h, 10));
  IDSCP_CSR_WRITE(mie, 0u);
  if (LRSC_EXC_COUNT(h) != ((idx & 1u) ? 0u : 1u)) fails |= 1u << 13;
  if (LRSC_IRQ_COUNT(h) != ((idx & 1u) ? 4u : 3u)) fails |= 1u << 13;
  return fails;
}
#endif

int main(void) {
  unsigned h = idscp_hart_id();
  unsigned fails;
  LRSC_EXC_COUNT(h) = 0;
  LRSC_IRQ_COUNT(h) = 0;
  IDSCP_CSR_WRITE(mtvec, (unsigned)lrsc_trap);
  fails = run_cases(h);
  IDSCP_MBOX_RESULT(h) = fails ? (0xBAD00000u | fails) : IDSCP_CRC32_CHECK;
  IDSCP_MBOX_DONE(h) = IDSCP_DONE_MAGIC;
  return (int)fails;
}
