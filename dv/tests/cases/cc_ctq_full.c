/* cc_ctq_full.c: control-core firmware of the full-queue test (fp_test.h). The compute harts
 * are never started. Configures a broadcast of FP_FULL_WORDS words to every compute hart and
 * pushes FP_ENTRIES words: the queue is full and nobody pops. Then:
 * 1. a push into the full queue: refused (the testbench checks its error response), STATUS
 *    shows overflow, level FP_ENTRIES and the words still to be pushed unchanged; the posted
 *    store's error sets INTC BUSERR bit 0 (cleared here);
 * 2. CMD bit 2 clears overflow (level and words to push unchanged);
 * 3. a second refused push sets overflow again;
 * 4. with the queue still full: a watchdog kick, a read of EMU bank 0's B_STATUS and a CMD abort
 *    (the testbench measures the latency of every access of the control core's register ports);
 *    STATUS then shows aborted, not busy, level 0.
 * Returns 0 when every check held. */
#include "idscp_sw.h"
#include "idscp_drv.h"
#include "fp_test.h"

#define FULL_TO_PUSH (FP_FULL_WORDS - FP_ENTRIES)
#define BUSERR_CC 0x1u

static unsigned full_status(unsigned overflow) {
  return FP_ST_BUSY_MASK | FP_ENTRIES | (overflow ? FP_ST_OVERFLOW_MASK : 0u) |
         (FULL_TO_PUSH << FP_ST_TO_PUSH_SHIFT);
}

static unsigned buserr(void) { return IDSCP_REG(IDSCP_INTC_BASE, IDSCP_INTC_BUSERR); }

int main(void) {
  unsigned i;
  unsigned n;
  unsigned st;
  idscp_ctq_configure(FP_HARTS, FP_FULL_WORDS, 1);
  for (i = 0; i < FP_ENTRIES; i++) idscp_ctq_push(fp_word(FP_SEED_FULL, i));
  if (idscp_ctq_status() != full_status(0)) return 1;
  IDSCP_REG(IDSCP_INTC_BASE, IDSCP_INTC_BUSERR) = BUSERR_CC;
  if (buserr() & BUSERR_CC) return 2;

  /* 1. Refused push. */
  idscp_ctq_push(fp_word(FP_SEED_FULL, FP_ENTRIES));
  st = idscp_ctq_status();
  if (st != full_status(1)) return 3;
  for (n = 0; (buserr() & BUSERR_CC) == 0u; n++) {
    if (n >= FP_MAX_POLLS) return 4;
  }
  IDSCP_REG(IDSCP_INTC_BASE, IDSCP_INTC_BUSERR) = BUSERR_CC;

  /* 2. Clear overflow. */
  IDSCP_REG(IDSCP_CTQ_BASE, IDSCP_CTQ_CMD) = FP_CMD_CLEAR_OVERFLOW;
  if (idscp_ctq_status() != full_status(0)) return 5;

  /* 3. Refused again. */
  idscp_ctq_push(fp_word(FP_SEED_FULL, FP_ENTRIES));
  if (idscp_ctq_status() != full_status(1)) return 6;

  /* 4. Kick, EMU read and abort with the queue full. */
  idscp_wdt_kick();
  (void)idscp_emu_status(0);
  idscp_ctq_abort();
  st = idscp_ctq_status();
  if ((st & (FP_ST_ABORTED_MASK | FP_ST_BUSY_MASK | FP_ST_DONE_MASK)) != FP_ST_ABORTED_MASK) {
    return 7;
  }
  if ((st & FP_ST_LEVEL_MASK) != 0u) return 8;
  IDSCP_REG(IDSCP_INTC_BASE, IDSCP_INTC_BUSERR) = BUSERR_CC;
  return 0;
}
