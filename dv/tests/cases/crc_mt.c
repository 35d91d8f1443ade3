/* crc_mt.c: CRC32 on several compute harts at once, from cacheable external memory (build with
 * CMP_HARTS, see crt0_cmp.S). Hart h (1..4) builds its own 256-entry table and its own
 * pseudo-random buffer (seed CRC_MT_SEED + h * CRC_MT_SEED_STEP, the byte is the top byte of
 * a linear congruential generator) by stores, then checksums the buffer table-driven PASSES
 * times with the loop of crc_ext.c (MARK(h) is written at the start of each pass and after the
 * last, for throughput windows), cross-checks the table result with the bitwise form, checks
 * "123456789", and reports: AUX(h) = CRC32 of the buffer, RESULT(h) = the check value, DONE(h).
 * The per-hart tables and buffers are contiguous (4 KB + 4 x BUF_BYTES), so they share no set
 * of the 2-way D-cache beyond its two ways; they sit in .data, not .bss. With CRC_DTCM they are
 * in the DTCM at CRC_DTCM_BASE instead (tables, then buffers).
 * Build parameters: PASSES (default 8), BUF_BYTES (default 256). */
#include "idscp_sw.h"
#include "crc32.h"

#ifndef PASSES
#define PASSES 8
#endif
#ifndef BUF_BYTES
#define BUF_BYTES 256
#endif
#define CRC_MT_HARTS 4
#define CRC_MT_SEED 0x12345678u
#define CRC_MT_SEED_STEP 0x9E3779B9u

static const unsigned char check_str[9] = {'1', '2', '3', '4', '5', '6', '7', '8', '9'};
#ifdef CRC_DTCM
/* Above the control core's DTCM area (which ends at 0x0010_1000). */
#define CRC_DTCM_BASE 0x00104000u
#define CRC_TABLE(h) ((unsigned *)(CRC_DTCM_BASE + (h) * 1024u))
#define CRC_BUF(h) ((unsigned char *)(CRC_DTCM_BASE + CRC_MT_HARTS * 1024u + (h) * BUF_BYTES))
#else
static unsigned table[CRC_MT_HARTS][256] __attribute__((section(".data.crc_mt"), aligned(32)));
static unsigned char buf[CRC_MT_HARTS][BUF_BYTES]
    __attribute__((section(".data.crc_mt"), aligned(32)));
#define CRC_TABLE(h) (table[h])
#define CRC_BUF(h) (buf[h])
#endif

int main(void) {
  unsigned hart;
  unsigned seed;
  unsigned crc = 0;
  unsigned check;
  unsigned *t;
  unsigned char *b;
  int fail = 0;
  __asm__ volatile("csrr %0, mhartid" : "=r"(hart));
  if (hart < 1 || hart > CRC_MT_HARTS) return 2;
  t = CRC_TABLE(hart - 1);
  b = CRC_BUF(hart - 1);
  seed = CRC_MT_SEED + hart * CRC_MT_SEED_STEP;
  crc32_build_table(t);
  for (unsigned i = 0; i < BUF_BYTES; i++) {
    seed = seed * 1664525u + 1013904223u;
    b[i] = (unsigned char)(seed >> 24);
  }
  for (unsigned pass = 0; pass < PASSES; pass++) {
    IDSCP_MARK(hart) = pass;
    crc = crc32_table(t, b, BUF_BYTES, 0);
  }
  IDSCP_MARK(hart) = PASSES;
  if (crc != crc32_bitwise(b, BUF_BYTES, 0)) fail = 1;
  check = crc32_table(t, check_str, sizeof(check_str), 0);
  IDSCP_MBOX_AUX(hart) = crc;
  IDSCP_MBOX_RESULT(hart) = check;
  IDSCP_MBOX_DONE(hart) = IDSCP_DONE_MAGIC;
  return fail | (check != IDSCP_CRC32_CHECK);
}
