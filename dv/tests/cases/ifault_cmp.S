/* ifault_cmp.S: compute program (RV32IMAC) of the test top_cmp_ifault: instruction access
 * faults on the second halfword of a 32-bit instruction (RISC-V privileged specification,
 * Machine Trap Value Register: for an instruction access fault mtval holds the address of the
 * portion of the instruction that faulted; mepc holds the instruction's address). main() is
 * called by crt0_cmp.S on every started hart (ifault_cmp: hart 1; ifault_cmp4, built with
 * CMP_HARTS: harts 1..4 at once, each running every probe).
 * Three 256-byte areas end where fetching ends (link_cmp_ifault.ld); the halfword after each
 * cannot be fetched:
 *   area 0, ITCM 0xFF00..0xFFFF: 0x1_0000 is past the 64 KB ITCM (no access, compute front-end
 *           chapter);
 *   area 1, external 0x8000_0F00..0x8000_0FFF: the bench answers the line at 0x8000_1000 with
 *           SLVERR;
 *   area 2, external 0x8FFF_FF00..0x8FFF_FFFF: 0x9000_0000 is in segment 9, device memory, not
 *           fetchable.
 * Each area (macro AREA) ends with c.nop at E - 4 and 0x0013, the low halfword of
 * "addi x0, x0, 0", at E - 2 (E = the area's end): the 32-bit instruction at E - 2 straddles
 * into the block at E, which faults. The area's probes are its entry points, reached from main
 * by jalr ra (the handler returns to ra):
 *   J1..J7 (offsets 0x00..0x3F): a jump to E - 2 or E - 4 (c.j, a 32-bit jal that itself
 *       straddles two blocks, a 32-bit jal at halfword 1, a taken beq, a c.j behind a divide
 *       whose result the next instruction needs, in the jump's block or in the block before); on
 *       the second pass the branch target buffer predicts the jump, so the target block is
 *       fetched right behind the jump's block, in J2 and J3 while that block (held by the
 *       divide) is still in the fetch buffer;
 *   F1..F9: entry points into one straight-line run from offset 0x40 that falls through into
 *       E - 2: a long run of mixed 16- and 32-bit instructions (32-bit ones straddling blocks)
 *       from E - 192 (F1) and from E - 142 (F2, an odd halfword), the run from a divide and its
 *       dependent add at E - 24 (F3: the buffer fills behind the stall), from E - 20, E - 16,
 *       E - 8, E - 6, E - 4 (c.nop, then the straddle) and E - 2 (the faulting instruction
 *       itself).
 * main runs the table of the 3 x 16 probes (probe_table: entry, faulting instruction's address)
 * twice. Before each call it puts the probe number (0..95) in s6; the trap handler appends
 * mcause, mepc, mtval and s6 to the hart's trap log (count, then 16 bytes per trap) and returns to
 * ra. After each call main checks that the log holds one more trap with mcause 1, mepc = the
 * faulting instruction's address F, mtval = F + 2 and the probe number. It writes its verdict (0
 * pass, else 8 * probe + the failing check: 1 count, 2 mcause, 3 mepc, 4 mtval, 5 probe number) to
 * the hart's mailbox result word, sets the done word and returns the verdict. Registers: s0 log,
 * s1 saved ra, s6 probe number, s2..s5 counters of the runs, t5/t6 divide operands, t1..t4 the
 * handler's. */
#define MBOX_RESULT 0x00100800
#define MBOX_DONE 0x00100820
#define DONE_MAGIC 0xD0E5D0E5
#define CAUSE_FETCH_ACCESS 1
#define NUM_AREAS 3
#define PROBES_PER_AREA 16
#define PASSES 2
#define LOG_SLOTS (PASSES * NUM_AREAS * PROBES_PER_AREA)
#define LOG_STRIDE 0x800
#define AREA_BYTES 0x100

/* W32 insn: the instruction in its 32-bit encoding (never compressed by the assembler). */
.macro W32 insn:vararg
  .option push
  .option norvc
  \insn
  .option pop
.endm

/* One area: the probes' code, ending with the straddling instruction at E - 2. */
.macro AREA p
\p\()_start:
/* J1: c.j to the straddle, alone in its block. */
\p\()_j1:
  c.j \p\()_str
  .balign 8
/* J2: divide, dependent c.add, c.j to the straddle, all in one block. */
\p\()_j2:
  W32 div t5, t5, t6
  c.add t5, t5
  c.j \p\()_str
/* J3: the same to the c.nop before the straddle. */
\p\()_j3:
  W32 div t5, t5, t6
  c.add t5, t5
  c.j \p\()_nop4
/* J4: three c.nop, then a 32-bit jal across the block boundary to the straddle. */
\p\()_j4:
  c.nop
  c.nop
  c.nop
  W32 jal x0, \p\()_str
/* J5: a taken beq (gshare-predicted from the second pass) to the straddle. */
\p\()_j5:
  W32 beq x0, x0, \p\()_str
  .balign 8
/* J6: c.nop, then a 32-bit jal at halfword 1 of the block to the straddle. */
\p\()_j6:
  c.nop
  W32 jal x0, \p\()_str
  c.nop
/* J7: divide and dependent add fill one block; the c.j to the straddle is in the next. */
\p\()_j7:
  W32 div t5, t5, t6
  W32 add t5, t5, t5
  c.j \p\()_str
  .balign 8
  .org \p\()_start + 0x40
/* F1: the long straight-line run (mixed lengths; 32-bit instructions at odd halfwords). */
\p\()_f1:
  W32 addi s2, s2, 1
  c.addi s3, 1
  W32 addi s4, s4, 3
  c.addi s5, 1
  c.addi s2, 2
  W32 addi s3, s3, -1
  W32 addi s4, s4, 1
  c.addi s5, -1
  W32 addi s2, s2, 5
  c.addi s3, 3
  c.addi s4, 1
  c.addi s5, 2
  W32 addi s2, s2, -2
  c.addi s3, -1
  W32 addi s4, s4, 2
  W32 addi s5, s5, 1
  c.addi s2, 1
/* F2: mid-run, at a 32-bit instruction on an odd halfword. */
\p\()_f2:
  W32 addi s3, s3, 4
  c.addi s4, -2
  W32 addi s5, s5, 3
  W32 addi s2, s2, 1
  c.addi s3, 1
  W32 addi s4, s4, -1
  c.addi s5, 1
  W32 addi s2, s2, 2
  c.addi s3, 2
  W32 addi s4, s4, 1
  c.addi s5, -1
  W32 addi s2, s2, 1
  c.addi s3, 1
  W32 addi s4, s4, 2
  c.addi s5, 1
  W32 addi s2, s2, -1
  c.addi s3, 2
  W32 addi s4, s4, 1
  c.addi s5, 3
  .rept 10
  W32 addi s4, s4, 1
  c.addi s5, 1
  .endr
  .org \p\()_start + 0xE8
/* F3: divide, dependent add: the buffer fills behind the stall. */
\p\()_f3:
  W32 div t5, t5, t6
/* F4: the add alone (no divide in flight). */
\p\()_f4:
  W32 add t5, t5, t5
/* F5: two 32-bit instructions, then three c.nop. */
\p\()_f5:
  W32 addi s2, s2, 1
  c.addi s3, 1
  c.nop
/* F6: the straddle's block from its first halfword. */
\p\()_f6:
  c.nop
/* F7 */
\p\()_f7:
  c.nop
/* F8: c.nop, then the straddle (E - 4). */
\p\()_nop4:
\p\()_f8:
  c.nop
/* F9: the faulting instruction (E - 2): its low halfword here, its high halfword past E. */
\p\()_str:
\p\()_f9:
  .half 0x0013
  .org \p\()_start + AREA_BYTES
.endm

/* probe_table entries of one area: entry address, address of the faulting instruction. */
.macro AREA_PROBES p
  .word \p\()_j1, \p\()_str
  .word \p\()_j2, \p\()_str
  .word \p\()_j3, \p\()_str
  .word \p\()_j4, \p\()_str
  .word \p\()_j5, \p\()_str
  .word \p\()_j6, \p\()_str
  .word \p\()_j7, \p\()_str
  .word \p\()_f1, \p\()_str
  .word \p\()_f2, \p\()_str
  .word \p\()_f3, \p\()_str
  .word \p\()_f4, \p\()_str
  .word \p\()_f5, \p\()_str
  .word \p\()_f6, \p\()_str
  .word \p\()_f7, \p\()_str
  .word \p\()_f8, \p\()_str
  .word \p\()_f9, \p\()_str
.endm

  .option push
  .option norelax
  .section .itcm_end, "ax"
  AREA a0
  .section .ext_line, "ax"
  AREA a1
  .section .seg8_end, "ax"
  AREA a2
  .option pop

  .section .rodata
  .balign 4
probe_table:
  AREA_PROBES a0
  AREA_PROBES a1
  AREA_PROBES a2
probe_table_end:
  .org probe_table + 8 * NUM_AREAS * PROBES_PER_AREA

  .section .text
  .globl main
main:
  mv s1, ra
  /* This hart's trap log: trap_log + (mhartid - 1) * LOG_STRIDE. */
  csrr t0, mhartid
  addi t0, t0, -1
  li t1, LOG_STRIDE
  mul t0, t0, t1
  la s0, trap_log
  add s0, s0, t0
  sw zero, 0(s0)
  la t0, trap_handler
  csrw mtvec, t0
  li t5, 0x12345
  li t6, 7
  li s6, 0
  li a5, PASSES
pass:
  la a3, probe_table
  la a4, probe_table_end
probe:
  lw t0, 0(a3)
  jalr ra, 0(t0)
  /* Trap s6 logged: count s6 + 1, slot s6 = {1, F, F + 2, s6}; a0 = 8 * s6 + check. */
  slli a0, s6, 3
  addi a0, a0, 1
  lw t1, 0(s0)
  addi t2, s6, 1
  bne t1, t2, verdict
  slli t0, s6, 4
  add t0, t0, s0
  addi a0, a0, 1
  lw t1, 4(t0)
  li t2, CAUSE_FETCH_ACCESS
  bne t1, t2, verdict
  addi a0, a0, 1
  lw t1, 8(t0)
  lw t2, 4(a3)
  bne t1, t2, verdict
  addi a0, a0, 1
  lw t1, 12(t0)
  addi t2, t2, 2
  bne t1, t2, verdict
  addi a0, a0, 1
  lw t1, 16(t0)
  bne t1, s6, verdict
  addi s6, s6, 1
  addi a3, a3, 8
  bltu a3, a4, probe
  addi a5, a5, -1
  bnez a5, pass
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

/* Logs mcause, mepc, mtval and s6 (at most LOG_SLOTS traps), then returns to ra. Uses t1..t4. */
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
  sw s6, 16(t1)
1:
  addi t4, t4, 1
  sw t4, 0(s0)
  csrw mepc, ra
  mret

/* One log per hart (LOG_STRIDE bytes each), outside .bss: hart 1 clears .bss while the other
 * harts already run; each hart clears its own count. */
  .section .trap_log, "aw", @nobits
  .balign 4
trap_log:
  .space 4 * LOG_STRIDE
