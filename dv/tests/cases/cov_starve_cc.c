/* cov_starve_cc.c: control-core firmware of the second run of top_cov_cc: contention on DTCM
 * bank 0 between the control core's data port (highest priority) and compute hart 1's data
 * port, so that the compute port waits for the anti-starvation limit of the bank's arbiter.
 * Sets the limit to its minimum (TCMCFG_STARVE, 8), maps segment 8 as cacheable compute memory
 * (as cc_boot.c does), starts hart 1 at CMP_ENTRY, then stores word after word to a buffer in
 * bank 0 (unrolled word stores, which the control core posts back to back) until the hart's
 * done word is set or STORMS rounds are over, then waits for the done word and checks the
 * hart's result word. The compute program (cov_starve_cmp.c) loads from its own words of the
 * same bank meanwhile; the two share no word. */
#include "idscp_sw.h"

#ifndef CMP_ENTRY
#error "CMP_ENTRY (compute restart PC) is not defined"
#endif

#define SEG8_VALUE (0x008u | IDSCP_SEG_CACHEABLE | IDSCP_SEG_CMP_ENABLE)
#define STARVE_MIN 8u
#define STORMS 200u

static unsigned storm_buf[8];

int main(void) {
  unsigned n;
  unsigned v = 0x5a5a0000u;
  IDSCP_SEG(8) = SEG8_VALUE;
  if (IDSCP_SEG(8) != SEG8_VALUE) return 2;
  IDSCP_REG32(IDSCP_TCMCFG_BASE + IDSCP_TCMCFG_STARVE) = STARVE_MIN;
  IDSCP_MBOX_DONE(1) = 0;
  IDSCP_MBOX_RESULT(1) = 0;
  IDSCP_MBOX_EXIT(1) = 0;
  IDSCP_RC_RESTART_PC_REG(1) = CMP_ENTRY;
  IDSCP_RC_RUN_REG = 0x2u;
  for (n = 0; n < STORMS && IDSCP_MBOX_DONE(1) != IDSCP_DONE_MAGIC; n++) {
    v++;
    __asm__ volatile(
        ".rept 8\n"
        "sw %0, 0(%1)\n"
        "sw %0, 4(%1)\n"
        "sw %0, 8(%1)\n"
        "sw %0, 12(%1)\n"
        "sw %0, 16(%1)\n"
        "sw %0, 20(%1)\n"
        "sw %0, 24(%1)\n"
        "sw %0, 28(%1)\n"
        ".endr\n"
        :
        : "r"(v), "r"(storm_buf)
        : "memory");
  }
  while (IDSCP_MBOX_DONE(1) != IDSCP_DONE_MAGIC) {
  }
  if (IDSCP_MBOX_RESULT(1) != IDSCP_CRC32_CHECK) return 4;
  return 0;
}
