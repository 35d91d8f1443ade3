/* crc_ext.c: compute-hart CRC32 from cacheable external memory. Builds the 256-entry table and
 * a pseudo-random buffer in external memory (stores through the store buffer and the AXI
 * manager; with CRC_DTCM in the DTCM at CRC_DTCM_BASE instead), checksums the buffer
 * table-driven PASSES times (the first passes warm the caches; MARK(h) is written at the start
 * of each pass and after the last, for throughput windows), cross-checks the table result with
 * the bitwise form, checks "123456789", and reports through the mailbox. Build parameters:
 * PASSES (default 1), BUF_BYTES (default 512), CRC_DTCM. */
#include "idscp_sw.h"
#include "crc32.h"

#ifndef PASSES
#define PASSES 1
#endif
#ifndef BUF_BYTES
#define BUF_BYTES 512
#endif

static const unsigned char check_str[9] = {'1', '2', '3', '4', '5', '6', '7', '8', '9'};
#ifdef CRC_DTCM
/* Table and buffer in the DTCM, above the control core's area (which ends at 0x0010_1000). */
#define CRC_DTCM_BASE 0x00104000u
static unsigned *const table = (unsigned *)CRC_DTCM_BASE;
static unsigned char *const buf = (unsigned char *)(CRC_DTCM_BASE + 1024u);
#else
static unsigned table[256];
static unsigned char buf[BUF_BYTES];
#endif
volatile unsigned ext_result[4];

int main(void) {
  unsigned hart;
  unsigned seed = 0x12345678u;
  unsigned crc = 0;
  unsigned check;
  int fail = 0;
  __asm__ volatile("csrr %0, mhartid" : "=r"(hart));
  crc32_build_table(table);
  for (unsigned i = 0; i < BUF_BYTES; i++) {
    seed = seed * 1664525u + 1013904223u;
    buf[i] = (unsigned char)(seed >> 24);
  }
  for (unsigned pass = 0; pass < PASSES; pass++) {
    IDSCP_MARK(hart) = pass;
    crc = crc32_table(table, buf, BUF_BYTES, 0);
  }
  IDSCP_MARK(hart) = PASSES;
  if (crc != crc32_bitwise(buf, BUF_BYTES, 0)) fail = 1;
  check = crc32_table(table, check_str, sizeof(check_str), 0);
  ext_result[0] = crc;
  ext_result[1] = check;
  IDSCP_MBOX_RESULT(hart) = check;
  IDSCP_MBOX_DONE(hart) = IDSCP_DONE_MAGIC;
  return fail | (check != IDSCP_CRC32_CHECK);
}
