/* restart_unc_cmp.S: compute program of the restart test (top_restart_unc;
 * restart_unc_test.h), hart 1 from the ITCM.
 * _start (RU_ENTRY): the load from the silent device word, then a `j .` that the hart reaches
 * only if the load completes.
 * ru_new (RU_NEW_ENTRY, the restart PC): each iteration reads INTC T_THRESHOLD[1] (the new
 * program's first access), writes the fast-page HEARTBEAT, adds 1 to RU_AMO_WORD with AMOADD.W
 * (the old value must be the iteration number: the firmware cleared the word), loads the
 * answered device word and checks the three values, then reads the stop word. At the end it
 * writes the iteration count and the first wrong value to the mailbox and its verdict to the
 * exit word, and sleeps. No C extension. */
#include "restart_unc_test.h"

#define MBOX_AUX(k) (0x001008C0 + 4 * (k))
#define MBOX_EXIT_1 0x001008A4
/* Fast-page HEARTBEAT (0xFFFF_F808) as an offset from x0. */
#define FP_X0_HEARTBEAT (-2040)

  .option norvc
  .section .text.start, "ax"
  .globl _start
_start:
  li x8, RU_SILENT
  lw x9, 0(x8)
ru_old_end:
  j ru_old_end

  .org RU_NEW_ENTRY - RU_ENTRY
  .globl ru_new
ru_new:
  li x8, RU_THRESH_ADDR
  li x13, RU_AMO_WORD
  li x15, RU_DEV
  li x16, MBOX_AUX(RU_AUX_STOP)
  li x10, 1
  li x20, 0
  li x23, 0
ru_loop:
  lw x9, 0(x8)
  sw x0, FP_X0_HEARTBEAT(x0)
  amoadd.w x11, x10, (x13)
  lw x12, 0(x15)
  li x17, RU_THRESH
  bne x9, x17, ru_bad_thresh
  bne x11, x20, ru_bad_amo
  li x17, RU_DEV_VALUE
  bne x12, x17, ru_bad_dev
  addi x20, x20, 1
  lw x18, 0(x16)
  beqz x18, ru_loop
  li x22, 1
  j ru_exit
ru_bad_thresh:
  mv x23, x9
  li x22, (RU_BAD_THRESH << 1) | 1
  j ru_exit
ru_bad_amo:
  mv x23, x11
  li x22, (RU_BAD_AMO << 1) | 1
  j ru_exit
ru_bad_dev:
  mv x23, x12
  li x22, (RU_BAD_DEV << 1) | 1
ru_exit:
  li x24, MBOX_AUX(RU_AUX_ITERS)
  sw x20, 0(x24)
  li x24, MBOX_AUX(RU_AUX_BAD)
  sw x23, 0(x24)
  li x24, MBOX_EXIT_1
  sw x22, 0(x24)
ru_sleep:
  wfi
  j ru_sleep

  .section .dev.data, "a"
  .word RU_DEV_VALUE
