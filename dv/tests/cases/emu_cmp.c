/* emu_cmp.c: compute side of the error-management test (emu_test.h, cc_emu.c). Every hart first
 * runs emu_rf_entry (emu_cmp_rf.S) and stops there on a register-file parity error; the control
 * core then restarts it at the normal entry (crt0_cmp.S, built for harts 1..4), which runs
 * main(). Hart EMU_CACHE_HART serves the control core's cache commands: it waits for a command
 * in IDSCP_MBOX_AUX(0), touches the command's line (a load miss whose refill writes the armed
 * array, then a second access that finds the flipped bit), checks the values and acknowledges
 * in its marker word, until EMU_CMD_END. The other harts end at once. Verdict: RESULT(h) = the
 * CRC32 check value and DONE(h) = done magic when every value was right. */
#include "idscp_sw.h"
#include "emu_test.h"

#define RESULT_FAIL_BASE 0xBAD00000u

#define EXT_LINE_INIT                                                                          \
  {EMU_EXT_WORD(0), EMU_EXT_WORD(1), EMU_EXT_WORD(2), EMU_EXT_WORD(3),                         \
   EMU_EXT_WORD(4), EMU_EXT_WORD(5), EMU_EXT_WORD(6), EMU_EXT_WORD(7)}

volatile unsigned ext_dc_line[EMU_LINE_WORDS]
    __attribute__((section(".ext_data_dc"), aligned(EMU_LINE_BYTES))) = EXT_LINE_INIT;
volatile unsigned ext_tag_line[EMU_LINE_WORDS]
    __attribute__((section(".ext_data_tag"), aligned(EMU_LINE_BYTES))) = EXT_LINE_INIT;

extern unsigned emu_ic_probe(void);
extern unsigned emu_ic_tag_probe(void);

/* Reads every word of a line twice (the refill, then hits) and checks the values. */
static unsigned touch_line(volatile unsigned *line) {
  unsigned bad = 0;
  unsigned pass;
  unsigned i;
  for (pass = 0; pass < 2u; pass++) {
    for (i = 0; i < EMU_LINE_WORDS; i++) {
      if (line[i] != EMU_EXT_WORD(i)) bad = 1;
    }
  }
  return bad;
}

static unsigned serve(unsigned cmd) {
  switch (cmd) {
    case EMU_CMD_DC_DATA: return touch_line(ext_dc_line);
    case EMU_CMD_DC_TAG: return touch_line(ext_tag_line);
    case EMU_CMD_IC_DATA: return (emu_ic_probe() + emu_ic_probe()) != 2u * EMU_IC_PROBE_VALUE;
    case EMU_CMD_IC_TAG:
      return (emu_ic_tag_probe() + emu_ic_tag_probe()) != 2u * EMU_IC_PROBE_VALUE;
    default: return 1;
  }
}

int main(void) {
  unsigned h;
  unsigned fail = 0;
  unsigned last = 0;
  __asm__ volatile("csrr %0, mhartid" : "=r"(h));
  if (h == EMU_CACHE_HART) {
    for (;;) {
      unsigned cmd = IDSCP_MBOX_AUX(0);
      if (cmd == last) continue;
      if (cmd == EMU_CMD_END) break;
      fail |= serve(cmd) << (cmd - EMU_CMD_DC_DATA);
      last = cmd;
      IDSCP_MARK(h) = EMU_ACK(cmd);
    }
  }
  IDSCP_MBOX_RESULT(h) = fail ? (RESULT_FAIL_BASE | fail) : IDSCP_CRC32_CHECK;
  IDSCP_MBOX_DONE(h) = IDSCP_DONE_MAGIC;
  return fail != 0u;
}
