/* ctq_cmp.S: start-up, context load and resume code of the context-queue test's compute
 * program (compute harts 1..CTQ_LAST_HART, ctq_test.h).
 * _start clears x1..x31, sets the stack of hart h at __stack_top - (h - 1) * 256, points
 * mscratch at the hart's register save area and calls ctq_main(hart) (ctq_cmp.c), which marks
 * the hart ready and waits for the broadcast in the driver's idscp_ctq_restore. ctq_exit ends
 * the hart like crt0_cmp.S with CMP_HARTS: the hart writes (verdict << 1) | 1 to its exit word;
 * hart 1 then waits for every other hart's exit word and writes tohost.
 * A context is loaded by the driver's restore routine (idscp_ctq_restore, sw/idscp_drv.c): it
 * waits in WFI until the hand-over interrupt is pending (mie = its bit 16 alone, mstatus.MIE = 0:
 * the interrupt wakes the hart and is not taken; the context-queue chapter, Hand-over interrupt:
 * it rises for each destination when the transfer's first word is valid), pops 32 words (word 0
 * into mepc, words 1..31 into x1..x31) and returns to word 0 with mret, so the broadcast takes
 * no interrupt. ctq_load_entry (the run-controller
 * restart PC of the restart phase) waits for the context with the hand-over interrupt (the
 * context-queue chapter, Hand-over interrupt: it rises for each destination when the transfer's
 * first word is valid): it sets mtvec to ctq_irq_entry, mie to the hand-over interrupt's bit 16
 * and mstatus.MIE, and waits in WFI; ctq_irq_entry masks every interrupt and calls the restore
 * routine. ctq_resume (the resume PC of every context) stores x1..x31 into the save area (x1
 * through mscratch) and calls ctq_resume_c(hart). The linker scripts place the restore routine's
 * section: link_cmp_ctq.ld at CTQ_PLACE bytes past an 8-byte boundary, ctq_cmp_2.ld (bring-up)
 * in the ITCM with the resume, context-load and trap-vector code of section .resume (the rest of
 * the program is in external memory there). */
#include "idscp_regs.h"
#include "ctq_test.h"

#define CMP_EXIT_BASE 0x001008A0
/* mie bit of the hand-over interrupt (local interrupt IDSCP_CMP_LOCAL_CTQ = 0, mip bit 16). */
#define CTQ_MIE_HANDOVER (1 << (IDSCP_MIP_LOCAL_BASE + IDSCP_CMP_LOCAL_CTQ))
/* mstatus.MIE (bit 3; IDSCP_MSTATUS_MIE_MASK carries a C suffix). */
#define CTQ_MSTATUS_MIE 0x8

  .option norvc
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
  call ctq_setup
  csrr a0, mhartid
  call ctq_main
  j ctq_exit

/* Stack and save area of this hart; keeps a0 and ra. */
ctq_setup:
  csrr t0, mhartid
  addi t1, t0, -1
  slli t1, t1, 8
  la sp, __stack_top
  sub sp, sp, t1
  slli t1, t0, CTQ_SAVE_BYTES_LOG2
  la t2, ctq_save
  add t1, t1, t2
  csrw mscratch, t1
  ret

  .globl ctq_exit
ctq_exit:
  slli a0, a0, 1
  ori a0, a0, 1
  csrr t1, mhartid
  li a1, CMP_EXIT_BASE
  slli t2, t1, 2
  add t2, a1, t2
  sw a0, 0(t2)
  li t3, 1
  bne t1, t3, 3f
  li t4, CTQ_HARTS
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
  la a1, tohost
  sw a0, 0(a1)
3:
  wfi
  j 3b

/* Fixed addresses: CTQ_RESUME_PC (section start) and CTQ_LOAD_PC (+ 0x100). */
  .section .resume, "ax"
  .globl ctq_resume
ctq_resume:
  csrrw x1, mscratch, x1
  sw x2, 8(x1)
  sw x3, 12(x1)
  sw x4, 16(x1)
  sw x5, 20(x1)
  sw x6, 24(x1)
  sw x7, 28(x1)
  sw x8, 32(x1)
  sw x9, 36(x1)
  sw x10, 40(x1)
  sw x11, 44(x1)
  sw x12, 48(x1)
  sw x13, 52(x1)
  sw x14, 56(x1)
  sw x15, 60(x1)
  sw x16, 64(x1)
  sw x17, 68(x1)
  sw x18, 72(x1)
  sw x19, 76(x1)
  sw x20, 80(x1)
  sw x21, 84(x1)
  sw x22, 88(x1)
  sw x23, 92(x1)
  sw x24, 96(x1)
  sw x25, 100(x1)
  sw x26, 104(x1)
  sw x27, 108(x1)
  sw x28, 112(x1)
  sw x29, 116(x1)
  sw x30, 120(x1)
  sw x31, 124(x1)
  csrr x2, mscratch
  sw x2, 4(x1)
  csrw mscratch, x1
  call ctq_setup
  csrr a0, mhartid
  call ctq_resume_c
#ifdef CTQ_BRINGUP_MIN
  tail ctq_exit
#else
  j ctq_exit
#endif

  .org CTQ_LOAD_PC - CTQ_RESUME_PC
  .globl ctq_load_entry
ctq_load_entry:
  call ctq_setup
  la t0, ctq_irq_entry
  csrw mtvec, t0
  li t0, CTQ_MIE_HANDOVER
  csrw mie, t0
  csrsi mstatus, CTQ_MSTATUS_MIE
1:
  wfi
  j 1b

/* Machine trap vector of the restart phase (direct mode, 4-byte aligned): the hand-over
 * interrupt. It masks every interrupt (mie = 0) before the first pop, so the interrupt, which
 * falls after the first pop is answered, is not taken again; mret to word 0 sets mstatus.MIE
 * from MPIE with mie still 0. */
  .align 2
  .globl ctq_irq_entry
ctq_irq_entry:
  csrw mie, x0
  j idscp_ctq_restore

  .section .tohost, "aw", @progbits
  .align 3
  .globl tohost
tohost:
  .dword 0
  .globl fromhost
fromhost:
  .dword 0
