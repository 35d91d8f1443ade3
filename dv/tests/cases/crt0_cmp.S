/* crt0_cmp.S: start-up of a compute hart (RV32IMAC, ilp32).
 * x1..x31 are cleared first: registers have no defined value after reset, and the
 * instruction-set simulator's boot code leaves values in a0, a1 and t0. The stack of hart h is
 * __stack_top - (h - 1) * 256. Hart 1 clears .bss. main() returns the test verdict; the hart
 * writes (verdict << 1) | 1 to tohost (1 = pass) and sleeps.
 * Built with CMP_HARTS (mask of the started harts, bit h = hart h), for programs that run on
 * several harts at once: the instruction-set simulator's host interface ends the whole run at
 * the first tohost write, so each hart writes (verdict << 1) | 1 to its exit word in the
 * mailbox page instead, and hart 1, after its own, waits for the exit word of every other
 * started hart and then writes tohost (1 if all passed, else the first failing exit word).
 * Programs built so keep no .bss: hart 1 clears it while the other harts already run. */
/* Exit words: IDSCP_MBOX_EXIT(h) of idscp_sw.h. */
#define CMP_EXIT_BASE 0x001008A0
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
  li x16, 0
  li x17, 0
  li x18, 0
  li x19, 0
  li x20, 0
  li x21, 0
  li x22, 0
  li x23, 0
  li x24, 0
  li x25, 0
  li x26, 0
  li x27, 0
  li x28, 0
  li x29, 0
  li x30, 0
  li x31, 0
  csrr t1, mhartid
  addi t2, t1, -1
  slli t2, t2, 8
  .option push
  .option norelax
  la sp, __stack_top
  .option pop
  sub sp, sp, t2
  li t3, 1
  bne t1, t3, 2f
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
#ifdef CMP_HARTS
  csrr t1, mhartid
  li a1, CMP_EXIT_BASE
  slli t2, t1, 2
  add t2, a1, t2
  sw a0, 0(t2)
  li t3, 1
  bne t1, t3, 3f
  li t4, CMP_HARTS
  li t5, 2
4:
  srl t6, t4, t5
  andi t6, t6, 1
  beqz t6, 6f
  slli t2, t5, 2
  add t2, a1, t2
5:
  lw t6, 0(t2)
  beqz t6, 5b
  li t3, 1
  beq t6, t3, 6f
  bne a0, t3, 6f
  mv a0, t6
6:
  addi t5, t5, 1
  li t3, 8
  bltu t5, t3, 4b
#endif
  la a1, tohost
  sw a0, 0(a1)
3:
  wfi
  j 3b

  .section .tohost, "aw", @progbits
  .align 3
  .globl tohost
tohost:
  .dword 0
  .globl fromhost
fromhost:
  .dword 0
