/* rtm_csrdata.S: compute program of the CSR-write data and mark PC test (top_rtm_csr_data;
 * rtm_test.h; one thread, pair (1,2), from cacheable external memory, link_cmp_rcv.ld). It
 * stores CSRD_VAL1 into the DTCM word CSRD_WORD1 and CSRD_VAL2 into CSRD_WORD2, then runs two
 * loops, each until the testbench changes its word:
 *   MARK(1) = 1; loop 1: t3 = CSRD_WORD1 (a load); four NOPs; csrw mscratch, t3; again while
 *   t3 = CSRD_VAL1;
 *   MARK(1) = 2; loop 2: t3 = CSRD_WORD2 (a load); four NOPs; if t3 = CSRD_VAL2: csrwi
 *   mscratch, 5 at P2 and again; else csrwi mscratch, 5 at P1 (eight bytes before P2) and leave.
 * The load is the only register write of each loop, so the testbench's two-bit register-file
 * injection into the trailing hart hits it (the NOPs make the next reader take t3 from the
 * register file). In loop 1 the trailing hart's CSR write then has other write data than the
 * leading hart's (a CSR mark of a CSR write, recovery unit chapter, Checks at the trailing
 * hart, rule 4: kind 5); in loop 2 it takes the other branch, and its record of the same number
 * is the CSR write at P1 where the leading hart's is the one at P2: the same class, CSR address
 * and data, another PC (rule 4: kind 4). Both paths of loop 2 have the same number of records
 * from the load to the CSR write.
 * After the loops: MARK(1) = 3, AUX(1) = mscratch (5), RESULT(1) = the CRC32 check value,
 * DONE(1) = the done word; main returns 0. No instruction-set simulator log: the loops end by
 * the testbench's writes. */
#include "idscp_regs.h"
#include "rtm_test.h"

#define MARK1 0x00100864
#define AUX1 0x001008C4
#define RESULT1 0x00100804
#define DONE1 0x00100824
#define CSRD_WORD1 0x00103104
#define CSRD_WORD2 0x00103108
#define CSRD_VAL1 0x5A5A0F0F
#define CSRD_VAL2 0x00C0FFEE

  .option norvc
  .section .text, "ax"
  .globl main
main:
  li s0, MARK1
  li s1, CSRD_WORD1
  li s2, CSRD_VAL1
  sw s2, 0(s1)
  li s3, CSRD_WORD2
  li s4, CSRD_VAL2
  sw s4, 0(s3)
  li t1, 1
  sw t1, 0(s0)
loop1:
  lw t3, 0(s1)
  nop
  nop
  nop
  nop
  csrw mscratch, t3
  beq t3, s2, loop1
  li t1, 2
  sw t1, 0(s0)
loop2:
  lw t3, 0(s3)
  nop
  nop
  nop
  nop
  beq t3, s4, 1f
  csrwi mscratch, 5
  j out2
1:
  csrwi mscratch, 5
  j loop2
out2:
  li t1, 3
  sw t1, 0(s0)
  csrr t4, mscratch
  li a0, AUX1
  sw t4, 0(a0)
  li a0, RESULT1
  li t1, 0xCBF43926
  sw t1, 0(a0)
  li a0, DONE1
  li t1, 0xD0E5D0E5
  sw t1, 0(a0)
  li a0, 0
  ret
