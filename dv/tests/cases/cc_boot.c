/* cc_boot.c: control-core boot and hand-off firmware of the top-level tests.
 * Maps segment 8 (0x8000_0000) as cacheable memory and segment 9 (0x9000_0000) as device
 * memory, both open to the compute harts, reads the entries back, clears the mailbox words
 * (result, done, exit) of each started hart, writes its restart PC and sets its RUN bit
 * through the private segment, then waits for every started hart's done word and checks its
 * result word.
 * Build parameters: CMP_ENTRY (restart PC), CMP_HARTS (RUN mask, bit h = hart h), CMP_RESULT
 * (the result word each hart must leave; default the CRC32 check value), CMP_RUN_GATE (when
 * defined, RUN is set only once the mailbox word AUX(0) holds this value, which the bench
 * writes), CMP_PRE_GATE (with CMP_RUN_GATE: the restart PC written first is CMP_ENTRY_PRE,
 * default CMP_ENTRY + 0xA40; once AUX(0) holds CMP_PRE_GATE the firmware writes CMP_ENTRY into
 * the restart PC of each started hart, then waits for CMP_RUN_GATE). */
#include "idscp_sw.h"

#ifndef CMP_ENTRY
#error "CMP_ENTRY (compute restart PC) is not defined"
#endif
#ifndef CMP_HARTS
#define CMP_HARTS 0x2u
#endif
#ifndef CMP_RESULT
#define CMP_RESULT IDSCP_CRC32_CHECK
#endif
#ifdef CMP_PRE_GATE
#ifndef CMP_RUN_GATE
#error "CMP_PRE_GATE needs CMP_RUN_GATE"
#endif
#ifndef CMP_ENTRY_PRE
#define CMP_ENTRY_PRE (CMP_ENTRY + 0xA40u)
#endif
#define CMP_FIRST_ENTRY CMP_ENTRY_PRE
#else
#define CMP_FIRST_ENTRY CMP_ENTRY
#endif

#define SEG8_VALUE (0x008u | IDSCP_SEG_CACHEABLE | IDSCP_SEG_CMP_ENABLE)
#define SEG9_VALUE (0x009u | IDSCP_SEG_DEVICE | IDSCP_SEG_CMP_ENABLE)

int main(void) {
  unsigned h;
  IDSCP_SEG(8) = SEG8_VALUE;
  IDSCP_SEG(9) = SEG9_VALUE;
  if (IDSCP_SEG(8) != SEG8_VALUE) return 2;
  if (IDSCP_SEG(9) != SEG9_VALUE) return 3;
  for (h = 1; h < 8; h++) {
    if ((CMP_HARTS >> h) & 1u) {
      IDSCP_MBOX_DONE(h) = 0;
      IDSCP_MBOX_RESULT(h) = 0;
      IDSCP_MBOX_EXIT(h) = 0;
      IDSCP_RC_RESTART_PC_REG(h) = CMP_FIRST_ENTRY;
    }
  }
#ifdef CMP_PRE_GATE
  while (IDSCP_MBOX_AUX(0) != CMP_PRE_GATE) {
  }
  for (h = 1; h < 8; h++) {
    if ((CMP_HARTS >> h) & 1u) IDSCP_RC_RESTART_PC_REG(h) = CMP_ENTRY;
  }
#endif
#ifdef CMP_RUN_GATE
  while (IDSCP_MBOX_AUX(0) != CMP_RUN_GATE) {
  }
#endif
  IDSCP_RC_RUN_REG = CMP_HARTS;
  for (h = 1; h < 8; h++) {
    if ((CMP_HARTS >> h) & 1u) {
      while (IDSCP_MBOX_DONE(h) != IDSCP_DONE_MAGIC) {
      }
      if (IDSCP_MBOX_RESULT(h) != CMP_RESULT) return 4;
    }
  }
  return 0;
}
