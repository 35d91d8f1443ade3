/* stream.c: streaming word loads from cold cacheable external memory, on one hart or on
 * several at once (build with CMP_HARTS for several, see crt0_cmp.S). Hart h (1..4):
 * 1. fills its own loop buffer of STREAM_BYTES at stream_base(h) and its own line buffer of
 *    LINE_BYTES at line_base(h) with pseudo-random words by stores (seed STREAM_SEED +
 *    h * STREAM_SEED_STEP, linear congruential generator, the loop buffer first); the
 *    write-through D-cache does not allocate on stores, so both stay cold; FENCE waits for the
 *    stores' acknowledgements;
 * 2. runs the load loop once over a small stack area in the DTCM, which brings the loop's code
 *    into the I-cache without touching the D-cache;
 * 3. MARK(h) = 1, the load loop over the loop buffer (32 word loads of consecutive words, four
 *    32-byte lines, per iteration, into eight registers whose values are not used), MARK(h) = 2;
 *    both markers are stores inside the same asm block as the loop;
 * 4. runs the straight-line sequence once over the last LINE_BYTES of its loop buffer (mostly
 *    cached by step 3), which brings the sequence's code into the I-cache;
 * 5. MARK(h) = 3, the straight-line sequence over the line buffer: LINE_BYTES / 4 word loads of
 *    consecutive words from one base register set before it (offsets -2048 .. 2044), no other
 *    instruction inside, MARK(h) = 4 (stores in the same asm block);
 * 6. sums both buffers with a plain loop (not measured) and compares them with the sum of the
 *    stored words; AUX(h) = the sum, RESULT(h) = CRC32 of "123456789", DONE(h).
 * Buffers are their size + 2 KB apart, so at equal progress the harts' lines fall into
 * different sets of the 2-way D-cache.
 * Build parameter: STREAM_BYTES (default 8192, a multiple of 128, at least LINE_BYTES). */
#include "idscp_sw.h"
#include "crc32.h"

#ifndef STREAM_BYTES
#define STREAM_BYTES 8192
#endif
#define STREAM_HARTS 4
#define STREAM_BASE 0x80010000u
#define STREAM_GAP 2048u
#define STREAM_SEED 0x2468ACE1u
#define STREAM_SEED_STEP 0x9E3779B9u
#define STREAM_WARM_BYTES 128
#define LINE_BASE 0x80030000u
#define LINE_BYTES 4096u /* one base register: offsets -2048 .. 2044 */

#if (STREAM_BYTES % 128) != 0
#error "STREAM_BYTES must be a multiple of 128"
#endif
#if STREAM_BYTES < LINE_BYTES
#error "STREAM_BYTES must be at least LINE_BYTES"
#endif

static const unsigned char check_str[9] = {'1', '2', '3', '4', '5', '6', '7', '8', '9'};

static inline unsigned stream_base(unsigned hart) {
  return STREAM_BASE + (hart - 1u) * (STREAM_BYTES + STREAM_GAP);
}

static inline unsigned line_base(unsigned hart) {
  return LINE_BASE + (hart - 1u) * (LINE_BYTES + STREAM_GAP);
}

/* Marker stores and the unrolled load loop over [p, end). */
static void __attribute__((noinline)) stream_loads(const volatile unsigned *p,
                                                   const volatile unsigned *end,
                                                   volatile unsigned *mark, unsigned first,
                                                   unsigned last) {
  __asm__ volatile(
      "sw %[first], 0(%[mark])\n"
      "1:\n"
      "lw t0, 0(%[p])\n lw t1, 4(%[p])\n lw t2, 8(%[p])\n lw t3, 12(%[p])\n"
      "lw t4, 16(%[p])\n lw t5, 20(%[p])\n lw t6, 24(%[p])\n lw a7, 28(%[p])\n"
      "lw t0, 32(%[p])\n lw t1, 36(%[p])\n lw t2, 40(%[p])\n lw t3, 44(%[p])\n"
      "lw t4, 48(%[p])\n lw t5, 52(%[p])\n lw t6, 56(%[p])\n lw a7, 60(%[p])\n"
      "lw t0, 64(%[p])\n lw t1, 68(%[p])\n lw t2, 72(%[p])\n lw t3, 76(%[p])\n"
      "lw t4, 80(%[p])\n lw t5, 84(%[p])\n lw t6, 88(%[p])\n lw a7, 92(%[p])\n"
      "lw t0, 96(%[p])\n lw t1, 100(%[p])\n lw t2, 104(%[p])\n lw t3, 108(%[p])\n"
      "lw t4, 112(%[p])\n lw t5, 116(%[p])\n lw t6, 120(%[p])\n lw a7, 124(%[p])\n"
      "addi %[p], %[p], 128\n"
      "bne %[p], %[end], 1b\n"
      "sw %[last], 0(%[mark])\n"
      : [p] "+r"(p)
      : [end] "r"(end), [mark] "r"(mark), [first] "r"(first), [last] "r"(last)
      : "t0", "t1", "t2", "t3", "t4", "t5", "t6", "a7", "memory");
}

/* Marker stores around the straight-line sequence of LINE_BYTES / 4 word loads of consecutive
 * words from base - 2048 to base + 2044 (eight destinations in turn, values not used). */
static void __attribute__((noinline)) stream_line(const volatile unsigned *base,
                                                  volatile unsigned *mark, unsigned first,
                                                  unsigned last) {
  __asm__ volatile(
      "sw %[first], 0(%[mark])\n"
      ".set stream_off, -2048\n"
      ".rept 128\n"
      "lw t0, stream_off+0(%[b])\n lw t1, stream_off+4(%[b])\n"
      "lw t2, stream_off+8(%[b])\n lw t3, stream_off+12(%[b])\n"
      "lw t4, stream_off+16(%[b])\n lw t5, stream_off+20(%[b])\n"
      "lw t6, stream_off+24(%[b])\n lw a7, stream_off+28(%[b])\n"
      ".set stream_off, stream_off+32\n"
      ".endr\n"
      "sw %[last], 0(%[mark])\n"
      :
      : [b] "r"(base), [mark] "r"(mark), [first] "r"(first), [last] "r"(last)
      : "t0", "t1", "t2", "t3", "t4", "t5", "t6", "a7", "memory");
}

int main(void) {
  unsigned hart;
  unsigned seed;
  unsigned sum = 0;
  unsigned check = 0;
  volatile unsigned *buf;
  volatile unsigned *lbuf;
  volatile unsigned warm[STREAM_WARM_BYTES / 4 + 1];
  int fail = 0;
  __asm__ volatile("csrr %0, mhartid" : "=r"(hart));
  if (hart < 1 || hart > STREAM_HARTS) return 2;
  buf = (volatile unsigned *)stream_base(hart);
  lbuf = (volatile unsigned *)line_base(hart);
  seed = STREAM_SEED + hart * STREAM_SEED_STEP;
  for (unsigned i = 0; i < STREAM_BYTES / 4; i++) {
    seed = seed * 1664525u + 1013904223u;
    buf[i] = seed;
    sum += seed;
  }
  for (unsigned i = 0; i < LINE_BYTES / 4; i++) {
    seed = seed * 1664525u + 1013904223u;
    lbuf[i] = seed;
    sum += seed;
  }
  __asm__ volatile("fence" ::: "memory");
  for (unsigned i = 0; i <= STREAM_WARM_BYTES / 4; i++) warm[i] = i;
  stream_loads(warm, warm + STREAM_WARM_BYTES / 4, &warm[STREAM_WARM_BYTES / 4], 0, 0);
  stream_loads(buf, buf + STREAM_BYTES / 4, &IDSCP_MARK(hart), 1, 2);
  stream_line(buf + (STREAM_BYTES - LINE_BYTES / 2) / 4, &warm[STREAM_WARM_BYTES / 4], 0, 0);
  stream_line(lbuf + LINE_BYTES / 8, &IDSCP_MARK(hart), 3, 4);
  for (unsigned i = 0; i < STREAM_BYTES / 4; i++) check += buf[i];
  for (unsigned i = 0; i < LINE_BYTES / 4; i++) check += lbuf[i];
  if (check != sum) fail = 1;
  check = crc32_bitwise(check_str, sizeof(check_str), 0);
  IDSCP_MBOX_AUX(hart) = sum;
  IDSCP_MBOX_RESULT(hart) = check;
  IDSCP_MBOX_DONE(hart) = IDSCP_DONE_MAGIC;
  return fail | (check != IDSCP_CRC32_CHECK);
}
