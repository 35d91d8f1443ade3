/* crc_tcm.c: compute-hart CRC32 of "123456789" from the ITCM (code) and the DTCM (data),
 * bitwise. Writes the checksum to the hart's mailbox result word and sets its done word;
 * returns 0 when the checksum is the known check value. */
#include "idscp_sw.h"
#include "crc32.h"

static const unsigned char check_str[9] = {'1', '2', '3', '4', '5', '6', '7', '8', '9'};

int main(void) {
  unsigned hart;
  unsigned crc;
  __asm__ volatile("csrr %0, mhartid" : "=r"(hart));
  crc = crc32_bitwise(check_str, sizeof(check_str), 0);
  IDSCP_MBOX_RESULT(hart) = crc;
  IDSCP_MBOX_DONE(hart) = IDSCP_DONE_MAGIC;
  return crc != IDSCP_CRC32_CHECK;
}
