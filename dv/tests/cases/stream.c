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
 * Build parameters: STREAM_BYTES (default 8192, a multiple of 128, at least LINE_BYTES);
 * STREAM_TRAFFIC (other read traffic during the streams): hart TRAFFIC_HART does not stream, it
 * runs traffic() instead: one uncached load from the device segment (TRAFFIC_DEV, segment 9)
 * every 64 cycles (or as fast as it can make them) and, after each, one 32-byte line of cold
 * code from cacheable external memory (an I-cache refill), in I-cache sets that the other
 * harts' straight-line sequence (aligned to 8 KB) does not use, so that their warmed sequence
 * stays cached; it stops
 * when mcycle reaches TRAFFIC_END (past the other harts' sequences). Its AUX word is the number
 * of uncached loads. STREAM_IDLE: the same harts, hart TRAFFIC_HART ends at once (the figure
 * of three harts without the traffic). */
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

#if defined(STREAM_TRAFFIC) || defined(STREAM_IDLE)
#define TRAFFIC_HART 4u
#define TRAFFIC_DEV 0x90000000u
#define TRAFFIC_END 200000u
#define LINE_ALIGN __attribute__((aligned(8192)))
#else
#define LINE_ALIGN
#endif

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
static void __attribute__((noinline)) LINE_ALIGN stream_line(const volatile unsigned *base,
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

#ifdef STREAM_TRAFFIC
/* Traffic: a poll loop (warm in the I-cache) makes one uncached load from TRAFFIC_DEV at each
 * deadline (every 64 cycles, the next deadline 64 cycles after the last one, so that a late load
 * is caught up: the hart waits for each load's data, so they follow each other as fast as the
 * hart can make them when that takes longer) and, after each load, runs one cold block: a
 * 32-byte line of straight-line code (an I-cache refill) that steps s5 to the next block and
 * returns. A chunk
 * holds 116 blocks (3,712 bytes) after an offset of 4,352 bytes from its 8 KB boundary (I-cache
 * sets 136 to 251; the 4,108-byte straight-line sequence, aligned to 8 KB, uses sets 0 to 128);
 * the last block of a chunk steps to the next chunk, the last of the last chunk to the first.
 * s1 = next deadline, s2 = device address, s3 = uncached loads, s4 = end, s5 = next block. */
static unsigned __attribute__((noinline)) traffic(void) {
  unsigned loads;
  __asm__ volatile(
      ".option push\n"
      ".option norvc\n"
      ".option norelax\n"
      "li s2, %[dev]\n"
      "li s3, 0\n"
      "li s4, %[end]\n"
      "la s5, .Ltraffic_block0\n"
      "csrr s1, mcycle\n"
      ".Ltraffic_poll:\n"
      "csrr t0, mcycle\n"
      "bltu t0, s1, .Ltraffic_poll\n"
      "lw t1, 0(s2)\n"
      "addi s3, s3, 1\n"
      "addi s1, s1, 64\n"
      "jr s5\n"
      ".Ltraffic_next:\n"
      "bltu t0, s4, .Ltraffic_poll\n"
      "j .Ltraffic_done\n"
      ".irp chunk, 0, 1, 2\n"
      ".balign 8192\n"
      ".skip 4352, 0\n"
      ".if \\chunk == 0\n"
      ".Ltraffic_block0:\n"
      ".endif\n"
      ".rept 115\n"
      "addi s5, s5, 32\n"
      "j .Ltraffic_next\n"
      "nop\n nop\n nop\n nop\n nop\n nop\n"
      ".endr\n"
      ".if \\chunk == 2\n"
      "la s5, .Ltraffic_block0\n"
      "nop\n"
      ".else\n"
      "li t1, 8192 - 3680\n"
      "add s5, s5, t1\n"
      ".endif\n"
      "j .Ltraffic_next\n"
      "nop\n nop\n nop\n nop\n"
      ".endr\n"
      ".Ltraffic_done:\n"
      "mv %[n], s3\n"
      ".option pop\n"
      : [n] "=r"(loads)
      : [dev] "i"(TRAFFIC_DEV), [end] "i"(TRAFFIC_END)
      : "t0", "t1", "s1", "s2", "s3", "s4", "s5", "memory");
  return loads;
}
#endif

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
#if defined(STREAM_TRAFFIC) || defined(STREAM_IDLE)
  if (hart == TRAFFIC_HART) {
#ifdef STREAM_TRAFFIC
    IDSCP_MBOX_AUX(hart) = traffic();
#else
    IDSCP_MBOX_AUX(hart) = 1;
#endif
    check = crc32_bitwise(check_str, sizeof(check_str), 0);
    IDSCP_MBOX_RESULT(hart) = check;
    IDSCP_MBOX_DONE(hart) = IDSCP_DONE_MAGIC;
    return check != IDSCP_CRC32_CHECK;
  }
#endif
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
