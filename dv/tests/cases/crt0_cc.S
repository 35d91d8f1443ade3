/* crt0_cc.S: start-up of the control core (RV32EMC, ilp32e).
 * Clears x1..x15 (no defined value after reset), sets the stack at the top of the control
 * core's DTCM area, clears .bss, calls main() and writes (main's return value << 1) | 1 to
 * the mailbox verdict word (1 = pass). Then sleeps. */
  .section .text.start, "ax"
  .globl _start
_start:
  li x1, 0
  li x2, 0
  li x3, 0
  li x4, 0
  li x5, 0
  li x6, 0
  li x7, 0
  li x8, 0
  li x9, 0
  li x10, 0
  li x11, 0
  li x12, 0
  li x13, 0
  li x14, 0
  li x15, 0
  .option push
  .option norelax
  la sp, __stack_top
  .option pop
  la a0, __bss_start
  la a1, __bss_end
1:
  bgeu a0, a1, 2f
  sw zero, 0(a0)
  addi a0, a0, 4
  j 1b
2:
  call main
  slli a0, a0, 1
  ori a0, a0, 1
  li a1, 0x00100840
  sw a0, 0(a1)
3:
  wfi
  j 3b
