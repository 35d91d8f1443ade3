/* wdt_cmp.c: compute hart of the watchdog test (wdt_test.h, cc_wdt.c). The hart runs its work
 * steps from its checkpoint, writing its heartbeat through the fast page after each step. In
 * its first run it hangs before step WDT_HANG_AT (a loop without heartbeats); the control
 * core's stage-1 handler restarts it at the program entry, and the second run resumes from the
 * checkpoint (kept in .data, which the start-up code does not clear) and completes the work.
 * Reports the sum in RESULT(1) (the testbench computes the expected sum) and passes when it
 * ran exactly twice. */
#include "idscp_sw.h"
#include "idscp_drv.h"
#include "wdt_test.h"

#define EXPECTED_RUNS 2u

/* In .data (explicitly: zero-initialized variables would go to .bss, which crt0_cmp.S clears at
 * every start). */
#define KEEP_ACROSS_RESTART __attribute__((section(".data")))
volatile unsigned runs KEEP_ACROSS_RESTART = 0;
volatile unsigned ckpt_steps KEEP_ACROSS_RESTART = 0;
volatile unsigned ckpt_sum KEEP_ACROSS_RESTART = WDT_SUM_INIT;

static void delay(void) {
  volatile unsigned n;
  for (n = 0; n < WDT_DELAY_LOOPS; n++) {
  }
}

int main(void) {
  unsigned run = runs;
  unsigned i;
  unsigned sum = ckpt_sum;
  runs = run + 1u;
  for (i = ckpt_steps; i < WDT_ITERATIONS; i++) {
    if (run == 0u && i == WDT_HANG_AT) {
      for (;;) {
      }
    }
    sum = sum * WDT_MUL + (i ^ WDT_XOR);
    ckpt_sum = sum;
    ckpt_steps = i + 1u;
    idscp_fp_heartbeat();
    delay();
  }
  IDSCP_MBOX_RESULT(WDT_HART) = sum;
  IDSCP_MBOX_DONE(WDT_HART) = IDSCP_DONE_MAGIC;
  return runs != EXPECTED_RUNS;
}
