/* ifault_cmp.S: compute program (RV32IMAC) of the test top_cmp_ifault: instruction access
 * faults on the second halfword of a 32-bit instruction (RISC-V privileged specification,
 * Machine Trap Value Register: for an instruction access fault mtval holds the address of the
 * portion of the instruction that faulted; mepc holds the instruction's address). main() is
 * called by crt0_cmp.S on hart 1.
 * Each of three 4-byte sections at the end of a fetchable region (link_cmp_ifault.ld) holds
 * c.nop (0x0001) in its low halfword and 0x0013, the low halfword of "addi x0, x0, 0", in its
 * high halfword; the halfword after it cannot be fetched:
 *   1. ITCM 0xFFFC: 0x1_0000 is past the 64 KB ITCM (no access, compute front-end chapter).
 *   2. External 0x8000_0FFC: the bench answers the line at 0x8000_1000 with SLVERR.
 *   3. External 0x8FFF_FFFC: 0x9000_0000 is in segment 9, device memory, not fetchable.
 * main jumps to each with jalr ra; c.nop retires, then the 32-bit instruction at + 2 takes the
 * instruction access fault. The trap handler appends mcause, mepc and mtval to the trap log
 * (count, then 16 bytes per trap: mcause, mepc, mtval, 0) and returns to ra. main then checks
 * the log: three traps, each mcause 1, mepc = section + 2, mtval = section + 4. It writes its
 * verdict (0 pass, else the number of the first failing check) to the hart's mailbox result
 * word, sets the done word and returns the verdict. */
#define MBOX_RESULT 0x00100800
#define MBOX_DONE 0x00100820
#define DONE_MAGIC 0xD0E5D0E5
#define CAUSE_FETCH_ACCESS 1
#define LOG_SLOTS 4
#define C_NOP_AND_ADDI_LO .half 0x0001, 0x0013

  .section .itcm_end, "ax"
  C_NOP_AND_ADDI_LO
  .section .ext_line, "ax"
  C_NOP_AND_ADDI_LO
  .section .seg8_end, "ax"
  C_NOP_AND_ADDI_LO

/* check n, log slot, section: a0 = n and return when the slot differs from the expected trap. */
.macro CHECK_SLOT n, slot, sect
  li a0, \n
  lw t1, 4 + 16 * \slot(s0)
  li t2, CAUSE_FETCH_ACCESS
  bne t1, t2, verdict
  li a0, \n + 1
  lw t1, 8 + 16 * \slot(s0)
  li t2, \sect + 2
  bne t1, t2, verdict
  li a0, \n + 2
  lw t1, 12 + 16 * \slot(s0)
  li t2, \sect + 4
  bne t1, t2, verdict
.endm

  .section .text
  .globl main
main:
  mv s1, ra
  la s0, trap_log
  la t0, trap_handler
  csrw mtvec, t0
  li t0, 0x0000FFFC
  jalr ra, 0(t0)
  li t0, 0x80000FFC
  jalr ra, 0(t0)
  li t0, 0x8FFFFFFC
  jalr ra, 0(t0)
  li a0, 1
  lw t1, 0(s0)
  li t2, 3
  bne t1, t2, verdict
  CHECK_SLOT 2, 0, 0x0000FFFC
  CHECK_SLOT 5, 1, 0x80000FFC
  CHECK_SLOT 8, 2, 0x8FFFFFFC
  li a0, 0
verdict:
  csrr t0, mhartid
  slli t0, t0, 2
  li t1, MBOX_RESULT
  add t1, t1, t0
  sw a0, 0(t1)
  li t1, MBOX_DONE
  add t1, t1, t0
  li t2, DONE_MAGIC
  sw t2, 0(t1)
  mv ra, s1
  ret

/* Logs mcause, mepc and mtval (at most LOG_SLOTS traps), then returns to ra. Uses t1..t4. */
  .balign 4
trap_handler:
  lw t4, 0(s0)
  li t1, LOG_SLOTS
  bgeu t4, t1, 1f
  slli t1, t4, 4
  add t1, t1, s0
  csrr t2, mcause
  sw t2, 4(t1)
  csrr t2, mepc
  sw t2, 8(t1)
  csrr t2, mtval
  sw t2, 12(t1)
1:
  addi t4, t4, 1
  sw t4, 0(s0)
  csrw mepc, ra
  mret

  .section .trap_log, "aw", @nobits
  .balign 4
trap_log:
  .space 4 + 16 * LOG_SLOTS
