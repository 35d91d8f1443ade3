/* cov_cc.S: control-core firmware (RV32EMC) of the test top_cov_cc: the exceptions of the
 * control core that no other top-level program takes, and its external data accesses at user
 * privilege. main() is called by crt0_cc.S and returns 0 (verdict pass) when every trap below
 * was taken once, in order, with the expected mcause and both external words read back as
 * stored; else the number of the failed check.
 *   1. ECALL in U mode (mcause 8): PMP entry 0 (TOR, R, W, X, up to the top of the address space)
 *      lets U mode fetch and access memory; MPP = U and MRET enter U mode, which stores a word to
 *      external memory, loads it back and takes the ECALL. The handler sets MPP = M, so that its
 *      MRET returns to M mode past the ECALL; main checks the loaded word. Then, in M mode with
 *      MPRV set and MPP = U (as MRET left it), a second store and load of external memory (their
 *      effective privilege is U); MPRV is cleared again. The AXI transactions of these four
 *      accesses carry AxPROT[0] = 0 (user access).
 *   2. A jump into an address that no block decodes (instruction access fault, mcause 1): the
 *      handler returns to the link register.
 *   3. A store to that address (store access fault, mcause 7) and a load from it (load access
 *      fault, mcause 5): the handler returns past the instruction.
 *   4. The context queue's done interrupt (local interrupt 17, CcLocalCtqDone): a CONFIG with
 *      word count 0 and hart 1 as destination makes the queue DONE in the next cycle (context
 *      queue chapter, CONFIG write), with mie bit 17 and mstatus.MIE set. The handler
 *      acknowledges done (CMD bit 1), clears mie bit 17 (the line falls a few cycles later) and
 *      returns to the interrupted instruction; main waits for it in a bounded loop.
 * The instructions that trap are assembled uncompressed (4 bytes, the handler steps by 4).
 * The trap log (count, then one mcause per exception) and the interrupt log (count, mcause) are
 * in .bss, in the DTCM area that the test reads back and compares with the model memory. The
 * handler uses t0..t2 only (the trap overwrites them); main sets them again after each trap and
 * waits for the interrupt with a0..a2. */
  .equ HOLE_ADDR, 0x00300000      /* no block decodes it: access fault */
  .equ MSTATUS_MPP, 0x1800
  .equ MSTATUS_MPRV, 0x20000
  .equ EXT_ADDR, 0x80020000       /* external memory (segment 8 at its reset attributes) */
  .equ EXT_WORD_U, 0x5a0f3c96     /* stored in U mode */
  .equ EXT_WORD_MPRV, 0x69c3f0a5  /* stored in M mode with MPRV set */
  .equ PMPCFG_TOR_RWX, 0x0f       /* entry 0: A = TOR, X, W, R */
  .equ CAUSE_FETCH_ACCESS, 1
  .equ CAUSE_LOAD_ACCESS, 5
  .equ CAUSE_STORE_ACCESS, 7
  .equ CAUSE_ECALL_U, 8
  .equ LOG_SLOTS, 8
  .equ CTQ_BASE, 0x00212000       /* private register segment + 0x2000 */
  .equ CTQ_CONFIG, CTQ_BASE + 0x0
  .equ CTQ_CMD, CTQ_BASE + 0x8
  .equ CTQ_CMD_ACK_DONE, 0x2
  .equ CTQ_CONFIG_HART1_COUNT0, 0x2  /* mask bit 1 (hart 1), word count 0, no broadcast */
  .equ MIE_CTQ_DONE, 0x20000      /* mie bit 16 + CcLocalCtqDone */
  .equ MSTATUS_MIE, 0x8
  .equ CAUSE_IRQ_CTQ_DONE, 0x80000011
  .equ IRQ_WAIT_LOOPS, 2000

  .section .text
  .globl main
main:
  addi sp, sp, -8
  sw ra, 4(sp)
  la t0, trap_handler
  csrw mtvec, t0
  li t0, -1
  csrw pmpaddr0, t0
  li t0, PMPCFG_TOR_RWX
  csrw pmpcfg0, t0

  /* 1. External accesses and ECALL in U mode, external accesses under MPRV */
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  la t0, u_mode
  csrw mepc, t0
  mret
u_mode:
  li a1, EXT_ADDR
  li a2, EXT_WORD_U
  sw a2, 0(a1)
  lw a0, 0(a1)
  .option push
  .option norvc
  ecall
  .option pop
  li t0, EXT_WORD_U
  beq a0, t0, 1f
  li a0, 8
  j done
1:
  li t0, MSTATUS_MPRV
  csrs mstatus, t0
  li a2, EXT_WORD_MPRV
  sw a2, 4(a1)
  lw a0, 4(a1)
  csrc mstatus, t0
  li t0, EXT_WORD_MPRV
  beq a0, t0, 1f
  li a0, 9
  j done
1:

  /* 2. Jump into the hole */
  li t0, HOLE_ADDR
  .option push
  .option norvc
  jalr ra, 0(t0)
  .option pop

  /* 3. Store to and load from the hole */
  li t0, HOLE_ADDR
  .option push
  .option norvc
  sw zero, 0(t0)
  .option pop
  li t0, HOLE_ADDR
  .option push
  .option norvc
  lw t1, 4(t0)
  .option pop

  /* 4. Done interrupt of the context queue */
  li t0, MIE_CTQ_DONE
  csrw mie, t0
  csrsi mstatus, MSTATUS_MIE
  li t0, CTQ_CONFIG
  li t1, CTQ_CONFIG_HART1_COUNT0
  sw t1, 0(t0)
  la a1, irq_log
  li a2, IRQ_WAIT_LOOPS
4:
  lw a0, 0(a1)
  bnez a0, 5f
  addi a2, a2, -1
  bnez a2, 4b
5:
  csrci mstatus, MSTATUS_MIE
  csrw mie, zero

  /* Check the logs: 4 exceptions with the causes 8, 1, 7, 5; one done interrupt */
  li a0, 6
  la t0, irq_log
  lw t1, 0(t0)
  li t2, 1
  bne t1, t2, done
  li a0, 7
  lw t1, 4(t0)
  li t2, CAUSE_IRQ_CTQ_DONE
  bne t1, t2, done
  li a0, 1
  la t0, trap_log
  lw t1, 0(t0)
  li t2, 4
  bne t1, t2, done
  li a0, 2
  lw t1, 4(t0)
  li t2, CAUSE_ECALL_U
  bne t1, t2, done
  li a0, 3
  lw t1, 8(t0)
  li t2, CAUSE_FETCH_ACCESS
  bne t1, t2, done
  li a0, 4
  lw t1, 12(t0)
  li t2, CAUSE_STORE_ACCESS
  bne t1, t2, done
  li a0, 5
  lw t1, 16(t0)
  li t2, CAUSE_LOAD_ACCESS
  bne t1, t2, done
  li a0, 0
done:
  lw ra, 4(sp)
  addi sp, sp, 8
  ret

/* Trap handler: logs mcause, then returns past the instruction (ECALL in U mode: in M mode;
 * instruction access fault: to the link register). Uses t0..t2 only, which main does not keep
 * across a trap. */
  .balign 4
trap_handler:
  csrr t0, mcause
  bltz t0, irq
  la t1, trap_log
  lw t2, 0(t1)
  addi t2, t2, 1
  sw t2, 0(t1)
  addi t2, t2, -LOG_SLOTS
  bgez t2, 1f
  addi t2, t2, LOG_SLOTS
  slli t2, t2, 2
  add t2, t2, t1
  sw t0, 0(t2)
1:
  li t1, CAUSE_FETCH_ACCESS
  bne t0, t1, 2f
  csrw mepc, ra
  mret
2:
  li t1, CAUSE_ECALL_U
  bne t0, t1, 3f
  li t1, MSTATUS_MPP
  csrs mstatus, t1
3:
  csrr t1, mepc
  addi t1, t1, 4
  csrw mepc, t1
  mret
irq:
  la t1, irq_log
  lw t2, 0(t1)
  addi t2, t2, 1
  sw t2, 0(t1)
  sw t0, 4(t1)
  li t1, CTQ_CMD
  li t2, CTQ_CMD_ACK_DONE
  sw t2, 0(t1)
  li t1, MIE_CTQ_DONE
  csrc mie, t1
  mret

  .section .bss
  .balign 4
trap_log:
  .space 4 * (LOG_SLOTS + 1)
irq_log:
  .space 8
