/* cc_ecc_probes.S: instruction sequences of the control-core TCM error test (cc_ecc.c, test
 * top_cc_ecc) whose order the compiler must not change, and the trap handler.
 * ecc_load<g>(a0 = word address, a1 = sink): t0 = ECC_SENTINEL, then "lw t0, 0(a0)", g
 * independent instructions, then the dependent "add t1, t0, t0", stores of t1 and t0 to the sink
 * pair; returns t0. A load that takes an access fault leaves t0 = ECC_SENTINEL (the handler skips
 * the load). The label ecc_load<g>_lw is the load's pc.
 * ecc_trap: records count, mcause, mtval and mepc at ECC_TRAP_REC; an instruction access fault
 * (cause 1) resumes at ra (the return address of the call into the ITCM snippet), any other
 * exception after the trapping 32-bit instruction. All code is uncompressed (norvc). */
#include "cc_ecc_test.h"

  .section .text
  .option push
  .option norvc
  .option norelax

.macro LOAD_PROBE g
  .globl ecc_load\g
  .globl ecc_load\g\()_lw
  .balign 8
ecc_load\g:
  li t0, ECC_SENTINEL
ecc_load\g\()_lw:
  lw t0, 0(a0)
  .rept \g
  addi t2, t2, 1
  .endr
  add t1, t0, t0
  sw t1, 0(a1)
  sw t0, 4(a1)
  mv a0, t0
  ret
.endm

  LOAD_PROBE 0
  LOAD_PROBE 1
  LOAD_PROBE 2

  .globl ecc_trap
  .balign 8
ecc_trap:
  addi sp, sp, -8
  sw t0, 0(sp)
  sw t1, 4(sp)
  li t0, ECC_TRAP_REC
  lw t1, 0(t0)
  addi t1, t1, 1
  sw t1, 0(t0)
  csrr t1, mcause
  sw t1, 4(t0)
  csrr t1, mtval
  sw t1, 8(t0)
  csrr t1, mepc
  sw t1, 12(t0)
  csrr t1, mcause
  addi t1, t1, -1
  bnez t1, 1f
  csrw mepc, ra
  j 2f
1:
  csrr t1, mepc
  addi t1, t1, 4
  csrw mepc, t1
2:
  lw t0, 0(sp)
  lw t1, 4(sp)
  addi sp, sp, 8
  mret

  .option pop
