/* rtm_work.c: compute program of the redundant-thread tests (rtm_test.h), from cacheable
 * external memory (link_cmp_rcv.ld), one thread per started hart or pair (built with
 * CMP_HARTS = the mask of the thread ids, see crt0_cmp.S), its data at the fixed addresses of
 * rtm_test.h. Thread t builds its CRC32 table and its pseudo-random input buffer of
 * RTM_BUF_BYTES (seed RTM_SEED + t * RTM_SEED_STEP, each byte the top byte of a linear
 * congruential generator) by stores, then runs PASSES passes: MARK(t) =
 * pass, the table-driven CRC32 c of the buffer, a store of c into the thread's result array, and
 * the store loop: output word i of the pass is v = c ^ (i * RTM_MIX) ^ (pass << 24), written by
 * one of four store patterns chosen by i % 4 (a word; two halfwords; four bytes; a word and then
 * byte 0 rewritten with bits [15:8] of v), so that every store size and byte enable occurs.
 * After the last pass it reports AUX(t) = c, RTM_OUTCRC(t) = the CRC32 of the output words
 * (read back), RESULT(t) = the CRC32 of "123456789" (the check value) and DONE(t); the program's
 * own checks (each pass's c equal to the last, the bitwise CRC32 of the buffer) give its exit
 * verdict. With RTM_INPUT_DTCM the input buffer is at RTM_IN_DTCM(t) in the DTCM, and each pass's
 * c may differ (the testbench rewrites the buffer while the thread reads it): the checks of the
 * passes are then left out. With RTM_IRQ the thread takes interrupts during the passes
 * (rtm_irq.c). With RTM_ATOMIC each pass also runs atomics on the thread's words RTM_AMO(t) in
 * the DTCM (cleared before the passes, word 2 set to RTM_AMO_KEEP): an AMOADD.W of 1 to word 0
 * (old value = pass), an LR.W/SC.W increment of word 1 by 2 (retried until the SC succeeds; the
 * LR's value = 2 * pass), an SC.W to word 2 right after it, without a reservation (it fails:
 * rd = 1, nothing written), and an AMOSWAP.W of pass into word 3 (old value = pass - 1, 0 at pass
 * 0), each value checked (exit verdict), then reads of the non-deterministic CSRs mcycle,
 * mcycleh and minstret (values unused; not mip, whose timer bit the instruction-set simulator's
 * own timer sets). Build parameters: PASSES (default 8). */
#include "idscp_sw.h"
#include "crc32.h"
#include "rtm_test.h"

#ifndef PASSES
#define PASSES 8
#endif

#ifdef RTM_IRQ
void rtm_irq_setup(unsigned t);
void rtm_irq_stop(void);
#endif

#ifdef RTM_ATOMIC
static inline unsigned amoadd_w(volatile unsigned *a, unsigned d) {
  unsigned r;
  __asm__ volatile("amoadd.w %0, %2, (%1)" : "=&r"(r) : "r"(a), "r"(d) : "memory");
  return r;
}

static inline unsigned amoswap_w(volatile unsigned *a, unsigned d) {
  unsigned r;
  __asm__ volatile("amoswap.w %0, %2, (%1)" : "=&r"(r) : "r"(a), "r"(d) : "memory");
  return r;
}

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

/* The atomics and CSR reads of one pass; returns 1 when a value differs from the expected. */
static int atomic_pass(volatile unsigned *w, unsigned pass) {
  int fail = 0;
  unsigned v;
  unsigned r;
  unsigned c;
  if (amoadd_w(&w[0], 1u) != pass) fail = 1;
  do {
    v = lr_w(&w[1]);
    r = sc_w(&w[1], v + 2u);
  } while (r != 0u);
  if (v != 2u * pass) fail = 1;
  if (sc_w(&w[2], pass) != 1u) fail = 1;
  if (amoswap_w(&w[3], pass) != (pass == 0u ? 0u : pass - 1u)) fail = 1;
  __asm__ volatile("csrr %0, mcycle" : "=r"(c));
  __asm__ volatile("csrr %0, mcycleh" : "=r"(c));
  __asm__ volatile("csrr %0, minstret" : "=r"(c));
  return fail;
}
#endif

static const unsigned char check_str[9] = {'1', '2', '3', '4', '5', '6', '7', '8', '9'};

static void store_pass(volatile unsigned *o, unsigned c, unsigned pass) {
  for (unsigned i = 0; i < RTM_OUT_WORDS; i++) {
    unsigned v = c ^ (i * RTM_MIX) ^ (pass << 24);
    volatile unsigned short *h = (volatile unsigned short *)&o[i];
    volatile unsigned char *b = (volatile unsigned char *)&o[i];
    switch (i & 3u) {
      case 0:
        o[i] = v;
        break;
      case 1:
        h[0] = (unsigned short)v;
        h[1] = (unsigned short)(v >> 16);
        break;
      case 2:
        b[0] = (unsigned char)v;
        b[1] = (unsigned char)(v >> 8);
        b[2] = (unsigned char)(v >> 16);
        b[3] = (unsigned char)(v >> 24);
        break;
      default:
        o[i] = v;
        b[0] = (unsigned char)(v >> 8);
        break;
    }
  }
}

int main(void) {
  unsigned t;
  unsigned seed;
  unsigned crc = 0;
  unsigned check;
  unsigned *tab;
  volatile unsigned char *b;
  volatile unsigned *o;
  volatile unsigned *results;
  int fail = 0;
  __asm__ volatile("csrr %0, mhartid" : "=r"(t));
  if (t < 1 || t > RTM_THREADS) return 2;
  tab = (unsigned *)RTM_TABLE(t);
#ifdef RTM_INPUT_DTCM
  b = (volatile unsigned char *)RTM_IN_DTCM(t);
#else
  b = (volatile unsigned char *)RTM_BUF(t);
#endif
  o = (volatile unsigned *)RTM_OUT(t);
  results = (volatile unsigned *)RTM_RESULTS(t);
  seed = RTM_SEED + t * RTM_SEED_STEP;
#ifdef RTM_IRQ
  rtm_irq_setup(t);
#endif
#ifdef RTM_ATOMIC
  volatile unsigned *amo = (volatile unsigned *)RTM_AMO(t);
  amo[0] = 0;
  amo[1] = 0;
  amo[2] = RTM_AMO_KEEP;
  amo[3] = 0;
#endif
  crc32_build_table(tab);
  for (unsigned i = 0; i < RTM_BUF_BYTES; i++) {
    seed = seed * 1664525u + 1013904223u;
    b[i] = (unsigned char)(seed >> 24);
  }
  for (unsigned pass = 0; pass < PASSES; pass++) {
    IDSCP_MARK(t) = pass;
    crc = crc32_table(tab, (const unsigned char *)b, RTM_BUF_BYTES, 0);
    results[pass] = crc;
    store_pass(o, crc, pass);
#ifdef RTM_ATOMIC
    if (atomic_pass(amo, pass)) fail = 1;
#endif
  }
  IDSCP_MARK(t) = PASSES;
#ifdef RTM_IRQ
  rtm_irq_stop();
#endif
#ifndef RTM_INPUT_DTCM
  for (unsigned pass = 0; pass < PASSES; pass++) {
    if (results[pass] != crc) fail = 1;
  }
  if (crc != crc32_bitwise((const unsigned char *)b, RTM_BUF_BYTES, 0)) fail = 1;
#endif
  check = crc32_table(tab, check_str, sizeof(check_str), 0);
  IDSCP_MBOX_AUX(t) = crc;
  RTM_OUTCRC(t) = crc32_table(tab, (const unsigned char *)o, 4u * RTM_OUT_WORDS, 0);
  IDSCP_MBOX_RESULT(t) = check;
  IDSCP_MBOX_DONE(t) = IDSCP_DONE_MAGIC;
  return fail | (check != IDSCP_CRC32_CHECK);
}
