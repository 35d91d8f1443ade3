/* rtm_mm.S: compute program of the mismatch test (rtm_test.h; one thread, pair (1,2), from
 * cacheable external memory, link_cmp_rcv.ld). Three phases, each a loop in which every
 * register that the loop writes feeds one check of the trailing hart, so that a silent upset of
 * any register write of the trailing hart inside the loop (the testbench's two-bit register-file
 * injection) gives one mismatch kind (recovery unit chapter, Checks at the trailing hart):
 *   MARK(1) = 1: the store loop: t0 += 3, stored at a0, a0 += 4, over RTM_MM_BUF1 (a held store
 *                whose data or address differs: kind 1);
 *   MARK(1) = 2: the load chase over RTM_MM_BUF2, whose words are all 4 (filled before the mark):
 *                t0 = the word at a0, a0 += t0 (a load whose address differs: kind 2);
 *   MARK(1) = 3: the count-down: t3 from RTM_MM_COUNT to 0, then a store of t3 (the harts' t3
 *                writes differ at the pair's next commit point: kind 6);
 *   MARK(1) = 4: the end: AUX(1) = t0 of the first loop, RESULT(1) = the CRC32 check value,
 *                DONE(1) = the done word; main returns 0.
 * Every other instruction between the marks writes no register. */
#include "idscp_regs.h"
#include "rtm_test.h"

#define MARK1 0x00100864
#define AUX1 0x001008C4
#define RESULT1 0x00100804
#define DONE1 0x00100824
/* Three instructions that write no register between a register write and its first reader, so
 * that the reader takes the register from the register file (not through forwarding or the
 * write-through of the write's W cycle) even when the hart issues in every cycle: an injected
 * word is read. */
#define SPACE nop; nop; nop

  .option norvc
  .section .text, "ax"
  .globl main
main:
  li s0, MARK1
  li a0, RTM_MM_BUF2
  li a1, RTM_MM_BUF2 + 4 * RTM_MM_WORDS
  li t1, 4
fill:
  sw t1, 0(a0)
  addi a0, a0, 4
  bne a0, a1, fill
  li a0, RTM_MM_BUF1
  li a1, RTM_MM_BUF1 + 4 * RTM_MM_WORDS
  li t0, 0
  li t1, 1
  sw t1, 0(s0)
store_loop:
  addi t0, t0, 3
  SPACE
  sw t0, 0(a0)
  addi a0, a0, 4
  SPACE
  bne a0, a1, store_loop
  mv s1, t0
  li a0, RTM_MM_BUF2
  li a1, RTM_MM_BUF2 + 4 * RTM_MM_WORDS
  li t1, 2
  sw t1, 0(s0)
chase:
  lw t0, 0(a0)
  SPACE
  add a0, a0, t0
  SPACE
  bne a0, a1, chase
  li t3, RTM_MM_COUNT
  li t1, 3
  sw t1, 0(s0)
count:
  addi t3, t3, -1
  SPACE
  bnez t3, count
  li a0, RTM_MM_BUF1
  sw t3, 0(a0)
  li t1, 4
  sw t1, 0(s0)
  li a0, AUX1
  sw s1, 0(a0)
  li a0, RESULT1
  li t1, 0xCBF43926
  sw t1, 0(a0)
  li a0, DONE1
  li t1, 0xD0E5D0E5
  sw t1, 0(a0)
  li a0, 0
  ret
