/* cov_starve_cmp.c: compute program (hart 1, external memory) of the second run of top_cov_cc:
 * loads from its own words of DTCM bank 0 while the control core stores to that bank (see
 * cov_starve_cc.c). Writes LOAD_WORDS words, then loads them back LOAD_ROUNDS times and checks
 * their sum; writes the CRC32 check value to its result word and sets its done word. Returns 0
 * when the sum is right. */
#include "idscp_sw.h"

#define LOAD_AREA 0x00100400u /* compute data area of the DTCM, bank 0 */
#define LOAD_WORDS 32u
#define LOAD_ROUNDS 64u

int main(void) {
  volatile unsigned *const w = (volatile unsigned *)LOAD_AREA;
  unsigned i;
  unsigned r;
  unsigned sum = 0;
  unsigned expect = 0;
  for (i = 0; i < LOAD_WORDS; i++) w[i] = i * 3u + 1u;
  for (i = 0; i < LOAD_WORDS; i++) expect += i * 3u + 1u;
  for (r = 0; r < LOAD_ROUNDS; r++) {
    unsigned s = 0;
    for (i = 0; i < LOAD_WORDS; i += 4) s += w[i] + w[i + 1] + w[i + 2] + w[i + 3];
    sum |= s ^ expect;
  }
  IDSCP_MBOX_RESULT(1) = IDSCP_CRC32_CHECK;
  IDSCP_MBOX_DONE(1) = IDSCP_DONE_MAGIC;
  return sum != 0;
}
