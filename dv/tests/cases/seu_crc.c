/* seu_crc.c: compute workload of the single-event-upset campaign, on every compute hart at
 * once (built with CMP_HARTS, see crt0_cmp.S), from cacheable external memory. Hart h fills
 * its own buffer (SEU_CMP_BYTES bytes of a linear congruential sequence, seed per hart) by
 * stores, checksums it twice with the bitwise CRC32 of crc32.h, sending a heartbeat to the
 * watchdog (fast-page write) every SEU_HB_BYTES bytes, checks that both passes agree and that
 * "123456789" gives the check value, and reports AUX(h) = CRC32 of the buffer, RESULT(h) = the
 * check value and DONE(h). The program keeps no state across a restart: a hart restarted at
 * its entry by the run controller starts from a known-good context (the code and constants in
 * memory, its registers cleared by crt0_cmp.S, its buffer rebuilt).
 * Sweep (doc/seu.rst): after DONE(h) the hart waits for the control core's SEU_SWEEP_GO, loads
 * every word of the program's cacheable image (the D-cache's SECDED check of each cached word,
 * its tag parity check), reads every register of its register file as an instruction source
 * twice (the second pass reads no value in flight, so every read is a parity-checked array
 * read) and writes SEU_SWEPT(h). */
#include "seu_test.h"
#include "crc32.h"

static const unsigned char check_str[9] = {'1', '2', '3', '4', '5', '6', '7', '8', '9'};
static unsigned char buf[SEU_LAST_HART][SEU_CMP_BYTES]
    __attribute__((section(".data.seu_crc"), aligned(32)));

extern char _start[];
extern char __bss_end[];

static inline void heartbeat(void) {
  __asm__ volatile("sw x0, %0(x0)" : : "i"(IDSCP_FP_X0_HEARTBEAT) : "memory");
}

static unsigned crc_pass(const unsigned char *b) {
  unsigned crc = 0;
  for (unsigned i = 0; i < SEU_CMP_BYTES; i += SEU_HB_BYTES) {
    heartbeat();
    crc = crc32_bitwise(b + i, SEU_HB_BYTES, crc); /* chained: the CRC of b[0..i+15] */
  }
  return crc;
}

/* Loads every word from the program's start to its last data line plus SEU_DC_SWEEP_TAIL. */
static void dc_sweep(void) {
  const volatile unsigned *p = (const volatile unsigned *)_start;
  const volatile unsigned *end =
      (const volatile unsigned *)(((unsigned)__bss_end + SEU_DC_SWEEP_TAIL + 31u) & ~31u);
  for (; p < end; p += 8) {
    (void)p[0];
    (void)p[1];
    (void)p[2];
    (void)p[3];
    (void)p[4];
    (void)p[5];
    (void)p[6];
    (void)p[7];
  }
}

/* x1..x31 as sources of instructions without effect (destination x0), twice. */
#define SEU_RF_READS                                                                        \
  "xor x0, x1, x2\n xor x0, x3, x4\n xor x0, x5, x6\n xor x0, x7, x8\n"                   \
  "xor x0, x9, x10\n xor x0, x11, x12\n xor x0, x13, x14\n xor x0, x15, x16\n"            \
  "xor x0, x17, x18\n xor x0, x19, x20\n xor x0, x21, x22\n xor x0, x23, x24\n"           \
  "xor x0, x25, x26\n xor x0, x27, x28\n xor x0, x29, x30\n xor x0, x31, x31\n"
static inline void rf_sweep(void) { __asm__ volatile(SEU_RF_READS SEU_RF_READS); }

int main(void) {
  unsigned hart;
  unsigned seed;
  unsigned crc_a;
  unsigned crc_b;
  unsigned check;
  unsigned char *b;
  __asm__ volatile("csrr %0, mhartid" : "=r"(hart));
  if (hart < SEU_FIRST_HART || hart > SEU_LAST_HART) return 2;
  heartbeat();
  b = buf[hart - 1];
  seed = SEU_CMP_SEED + hart * SEU_CMP_STEP;
  for (unsigned i = 0; i < SEU_CMP_BYTES; i++) {
    seed = seu_lcg(seed);
    b[i] = (unsigned char)(seed >> 24);
  }
  crc_a = crc_pass(b);
  crc_b = crc_pass(b);
  check = crc32_bitwise(check_str, sizeof(check_str), 0);
  heartbeat();
  IDSCP_MBOX_AUX(hart) = crc_a;
  IDSCP_MBOX_RESULT(hart) = check;
  IDSCP_MBOX_DONE(hart) = IDSCP_DONE_MAGIC;
  while (SEU_SWEEP_GO != SEU_SWEEP_MAGIC) {
  }
  dc_sweep();
  rf_sweep();
  SEU_SWEPT(hart) = SEU_SWEEP_MAGIC;
  return (crc_a != crc_b) | (check != IDSCP_CRC32_CHECK);
}
