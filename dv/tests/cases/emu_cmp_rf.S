/* emu_cmp_rf.S: fixed-address code of the error-management test's compute program
 * (emu_test.h). emu_rf_entry (EMU_RF_ENTRY, the first restart PC of every hart) writes t0 while
 * the control core has armed the hart's register-file injection, so the write stores a wrong
 * parity bit; after EMU_RF_NOPS nops the add at EMU_RF_READ_PC reads t0 from the array and the
 * hart stops with a parity error (it never gets past it). emu_ic_probe and emu_ic_tag_probe are
 * the code lines of the I-cache tests in cacheable external memory. */
#include "emu_test.h"

  .option norvc
  .section .rf_entry, "ax"
  .globl emu_rf_entry
emu_rf_entry:
  li t0, EMU_RF_VALUE
  .rept EMU_RF_NOPS
  nop
  .endr
emu_rf_read:
  add t1, t0, t0
1:
  j 1b

  .section .ext_code_ic, "ax"
  .globl emu_ic_probe
emu_ic_probe:
  li a0, EMU_IC_PROBE_VALUE
  ret

  .section .ext_code_tag, "ax"
  .globl emu_ic_tag_probe
emu_ic_tag_probe:
  li a0, EMU_IC_PROBE_VALUE
  ret
