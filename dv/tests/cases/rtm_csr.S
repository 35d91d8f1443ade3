/* rtm_csr.S: compute program of the CSR-address mismatch test (rtm_test.h; one thread, pair
 * (1,2), from cacheable external memory, link_cmp_rcv.ld). After MARK(1) = 1 it loops until the
 * DTCM word RTM_CSR_FLAG, which it clears first and the testbench sets later, is not zero:
 *   loop: t3 = RTM_CSR_FLAG (a load); four NOPs; if t3 != 0 leave; a read of mcycle into x0;
 *   again.
 * The load is the only register write of the loop, so the testbench's two-bit register-file
 * injection into the trailing hart hits it; the injection flips the stored codeword, and the
 * NOPs make the branch read t3 from the register file rather than from the load's forwarded
 * value: the trailing hart's t3 is not zero, it leaves the loop and its next record (a read of
 * minstret) has the record number of the leading hart's read of mcycle (recovery unit chapter,
 * Checks at the trailing hart: kind 5, the CSR address of a non-deterministic CSR read).
 * After the loop: the read of minstret, MARK(1) = 2, AUX(1) = t3, RESULT(1) = the CRC32 check
 * value, DONE(1) = the done word; main returns 0. No instruction-set simulator log: the loop's
 * end is the testbench's write. */
#include "idscp_regs.h"
#include "rtm_test.h"

#define MARK1 0x00100864
#define AUX1 0x001008C4
#define RESULT1 0x00100804
#define DONE1 0x00100824

  .option norvc
  .section .text, "ax"
  .globl main
main:
  li s0, MARK1
  li s1, RTM_CSR_FLAG
  sw zero, 0(s1)
  li t1, 1
  sw t1, 0(s0)
loop:
  lw t3, 0(s1)
  nop
  nop
  nop
  nop
  bnez t3, out
  csrrs x0, mcycle, x0
  j loop
out:
  csrr t5, minstret
  li t1, 2
  sw t1, 0(s0)
  li a0, AUX1
  sw t3, 0(a0)
  li a0, RESULT1
  li t1, 0xCBF43926
  sw t1, 0(a0)
  li a0, DONE1
  li t1, 0xD0E5D0E5
  sw t1, 0(a0)
  li a0, 0
  ret
