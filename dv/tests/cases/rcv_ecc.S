/* rcv_ecc.S: SECDED of the recovery log and the checkpoint file (rcv_test.h; harts 1..4, each
 * started alone by the testbench, built with CMP_HARTS, see crt0_cmp.S; from cacheable external
 * memory, link_cmp_rcv.ld). Every hart runs the same code:
 * - x3..x31 but x10 (ra and sp are kept) take the values ECC_V(r), a CSR write (a commit point)
 *   after every four, so that no commit is long; twelve nops let the last commit end;
 * - x10 = the path word at sp - 8 (written by the testbench before the run), a CSR write B0 (a
 *   commit point), two nops and a WFI (W0): its commit writes only the checkpoint PC. The hart
 *   sleeps (no interrupt is enabled) until the testbench's ROLLBACK command rolls it back to the
 *   checkpoint after W0, which wakes it; meanwhile the testbench may arm the injection registers
 *   of the hart's log and checkpoint file;
 * - with a path word other than 0, 1,500 nops: no register write (their interval commit points
 *   write only the checkpoint PC), so that the firmware has taken the EMU record of the W0
 *   rollback before the commit below reports its event; with 0 none, so that no commit point
 *   lies between W0 and W1 (seven records, under the default RCV_INTERVAL of 16);
 * - the marker hint addi x0, x0, 0x5EC, then the one write of x10 of its interval (add x10, x8,
 *   x9: x10 = ECC_V(8) + ECC_V(9)), the first log write after W0, whose log entry the testbench
 *   corrupts, three nops, and a WFI (W1): its retire is the commit point whose commit reads that
 *   entry and writes checkpoint word 10 (on the path without nops the first checkpoint write
 *   after W0), then word 0. The hart sleeps until a ROLLBACK command rolls it back to the
 *   checkpoint after W1: the registers are then the checkpoint file's;
 * - snapshot 1: x3..x31 stored at sp - 256 + 4 (r - 3), then a second WFI (W2); the testbench
 *   corrupts a word of the checkpoint file while the hart sleeps and wakes it by a ROLLBACK
 *   command, whose restore reads the word;
 * - snapshot 2: x3..x31 stored at sp - 128 + 4 (r - 3); AUX(h) = x10, RESULT(h) = the CRC32 check
 *   value and DONE(h) = the done word, as the firmware expects; main returns 0.
 * Between W0 and the x10 write, between W1 and W2 and after W2 no register is written before the
 * snapshot's stores, so each snapshot holds the values the restore wrote. A hart restarted
 * through the context queue (after an escalation) runs all of it again. No Spike log: Spike's
 * WFI waits for an interrupt. */
#define ECC_MUL 0x9E3779B9
#define ECC_XOR 0x5A0F3C00
#define ECC_V(r) (((ECC_MUL * (r)) ^ ECC_XOR) & 0xFFFFFFFF)
#define ECC_MBOX 0x00100800
#define ECC_CHECK 0xCBF43926
#define ECC_DONE 0xD0E5D0E5

  .macro ecc_set regs:vararg
  .irp r, \regs
  li x\r, ECC_V(\r)
  .endr
  csrw mscratch, zero
  .endm

  .macro ecc_snap base
  .irp r, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23, 24, 25, \
    26, 27, 28, 29, 30, 31
  sw x\r, (\base + 4 * (\r - 3))(sp)
  .endr
  .endm

  .option norvc
  .section .text, "ax"
  .globl main
main:
  ecc_set 3, 4, 5, 6
  ecc_set 7, 8, 9, 11
  ecc_set 12, 13, 14, 15
  ecc_set 16, 17, 18, 19
  ecc_set 20, 21, 22, 23
  ecc_set 24, 25, 26, 27
  ecc_set 28, 29, 30, 31
  .rept 12
  nop
  .endr
  lw x10, -8(sp)            /* the path word */
  csrw mscratch, zero       /* B0 */
  nop
  nop
  wfi                       /* W0 */
  beqz x10, 1f
  .rept 1500
  nop
  .endr
1:
  addi x0, x0, 0x5EC        /* marker: the next log entry of x10 is corrupted */
  add x10, x8, x9
  nop
  nop
  nop
  wfi                       /* W1 */
  ecc_snap -256
  wfi                       /* W2 */
  ecc_snap -128
  csrr t0, mhartid
  slli t0, t0, 2
  li t1, ECC_MBOX
  add t1, t1, t0
  sw x10, 0xC0(t1)          /* AUX(h) */
  li t2, ECC_CHECK
  sw t2, 0x00(t1)           /* RESULT(h) */
  li t2, ECC_DONE
  sw t2, 0x20(t1)           /* DONE(h) */
  li a0, 0
  ret
