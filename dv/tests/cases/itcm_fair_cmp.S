/* itcm_fair_cmp.S: compute program of the ITCM fetch fairness test (top_itcm_fair;
 * itcm_fair_test.h). Every hart enters at _start (FAIR_ENTRY) and branches by mhartid: harts 1
 * and 2 jump to fair_ext_spin (a `j .` in cacheable external memory), hart 3 spins in a `j .` in
 * the ITCM, hart 4 sets its store address and runs fair_loop (FAIR_ADDI addi, a sw to the DTCM
 * and a j back, 56 bytes from an 8-byte boundary: seven fetch blocks). No C extension: every
 * instruction is 32 bits. */
#include "itcm_fair_test.h"

  .option norvc
  .section .text.start, "ax"
  .globl _start
_start:
  csrr t0, mhartid
  li t1, 3
  beq t0, t1, fair_hart3
  li t1, 4
  beq t0, t1, fair_hart4
  li t2, FAIR_EXT_SPIN
  jr t2

  .balign 8
fair_hart3:
  j fair_hart3

  .balign 8
fair_hart4:
  li x20, FAIR_WORD
  li x5, 0
  .balign 8
fair_loop:
  .rept FAIR_ADDI
  addi x5, x5, 1
  .endr
  sw x5, 0(x20)
  j fair_loop

  .section .ext.text, "ax"
  .globl fair_ext_spin
fair_ext_spin:
  j fair_ext_spin
