/* rcv_csr.c: compute program of the checkpoint-CSR tests (top_rcv_csr as rcv_csr,
 * top_rcv_csr_inj as rcv_csr_inj; rcv_test.h, harts 1..4 at once, built with CMP_HARTS, see
 * crt0_cmp.S), from cacheable external memory (link_cmp_rcv.ld). The CRC32 passes of rcv_crc.c,
 * with the writable CSRs set first: hart h writes mscratch, mtvec (direct mode), mepc, mie,
 * mcause, mtval and mstatus.MPIE with values of its own (RCV_CSR_* below; mstatus.MIE stays 0,
 * so no interrupt is taken and the trap vector is never used), then runs PASSES passes, each:
 * with RCV_PASS_WRITE (rcv_csr_inj) one write of the CSR of the hart's own checkpoint CSR word
 * with the value it already holds (hart 1 csrs mstatus with MPIE: word 0; hart 2 mscratch: word
 * 6; hart 3 mepc: word 3; hart 4 mtval: word 5), so that the copy write after its commit point
 * is the one that an injection register armed during the pass before takes, and into that word;
 * MARK(h) = pass; the table-driven CRC32 of the buffer REPEAT times (no CSR access); a read of
 * the seven CSRs, each compared with the value written, and a store of the CRC. After the last
 * pass (MARK(h) = PASSES) it clears mie and mstatus.MPIE, cross-checks the stored results and
 * the bitwise form, checks "123456789" and reports: AUX(h) = CRC32 of the buffer, RESULT(h) =
 * the check value (its complement after a CSR read that differed from the value written),
 * DONE(h). A hart restarted through the context queue runs all of it again. Build parameters:
 * PASSES (default 12), REPEAT (default 1), RCV_PASS_WRITE (default off). */
#include "idscp_sw.h"
#include "crc32.h"
#include "rcv_test.h"

#ifndef PASSES
#define PASSES 12
#endif
#ifndef REPEAT
#define REPEAT 1
#endif

/* The values of hart h. mie: only MSIE, MTIE and MEIE (the bits that the instruction-set
 * simulator implements as well). */
#define RCV_CSR_MSCRATCH(h) (0x5C5C0000u ^ ((h) * 0x01010101u))
#define RCV_CSR_MTVEC(h) (0x80004000u + (h) * 0x40u)
#define RCV_CSR_MEPC(h) (0x80006000u + (h) * 0x12u)
#define RCV_CSR_MIE(h) (((h) & 1u) ? 0x888u : 0x088u)
#define RCV_CSR_MCAUSE(h) (0x80000010u + (h))
#define RCV_CSR_MTVAL(h) (0xA5A50000u + (h) * 0x1111u)
#define RCV_MSTATUS_MPIE 0x80u
#define RCV_MSTATUS_MASK 0x88u /* MIE and MPIE */

static const unsigned char check_str[9] = {'1', '2', '3', '4', '5', '6', '7', '8', '9'};
static unsigned table[RCV_HARTS][256] __attribute__((section(".data.rcv"), aligned(32)));
static unsigned char buf[RCV_HARTS][RCV_BUF_BYTES] __attribute__((section(".data.rcv"),
                                                                  aligned(32)));
static unsigned results[RCV_HARTS][PASSES] __attribute__((section(".data.rcv"), aligned(32)));

#define CSR_READ(name, v) __asm__ volatile("csrr %0, " #name : "=r"(v))
#define CSR_WRITE(name, v) __asm__ volatile("csrw " #name ", %0" : : "r"(v))

static void csr_set(unsigned h) {
  CSR_WRITE(mscratch, RCV_CSR_MSCRATCH(h));
  CSR_WRITE(mtvec, RCV_CSR_MTVEC(h));
  CSR_WRITE(mepc, RCV_CSR_MEPC(h));
  CSR_WRITE(mie, RCV_CSR_MIE(h));
  CSR_WRITE(mcause, RCV_CSR_MCAUSE(h));
  CSR_WRITE(mtval, RCV_CSR_MTVAL(h));
  __asm__ volatile("csrs mstatus, %0" : : "r"(RCV_MSTATUS_MPIE));
}

#ifdef RCV_PASS_WRITE
/* The one CSR write of a pass: the CSR of hart h's word, with its value. */
static void csr_pass_write(unsigned h) {
  switch (h) {
    case 1:
      __asm__ volatile("csrs mstatus, %0" : : "r"(RCV_MSTATUS_MPIE));
      break;
    case 2:
      CSR_WRITE(mscratch, RCV_CSR_MSCRATCH(2u));
      break;
    case 3:
      CSR_WRITE(mepc, RCV_CSR_MEPC(3u));
      break;
    default:
      CSR_WRITE(mtval, RCV_CSR_MTVAL(4u));
      break;
  }
}
#endif

/* 0 when every CSR reads the value written; else a bit per CSR that differs. */
static unsigned csr_check(unsigned h) {
  unsigned v;
  unsigned bad = 0;
  CSR_READ(mstatus, v);
  if ((v & RCV_MSTATUS_MASK) != RCV_MSTATUS_MPIE) bad |= 1u;
  CSR_READ(mie, v);
  if (v != RCV_CSR_MIE(h)) bad |= 2u;
  CSR_READ(mtvec, v);
  if (v != RCV_CSR_MTVEC(h)) bad |= 4u;
  CSR_READ(mepc, v);
  if (v != RCV_CSR_MEPC(h)) bad |= 8u;
  CSR_READ(mcause, v);
  if (v != RCV_CSR_MCAUSE(h)) bad |= 16u;
  CSR_READ(mtval, v);
  if (v != RCV_CSR_MTVAL(h)) bad |= 32u;
  CSR_READ(mscratch, v);
  if (v != RCV_CSR_MSCRATCH(h)) bad |= 64u;
  return bad;
}

int main(void) {
  unsigned hart;
  unsigned seed;
  unsigned crc = 0;
  unsigned check;
  unsigned bad = 0;
  unsigned *t;
  unsigned char *b;
  int fail = 0;
  __asm__ volatile("csrr %0, mhartid" : "=r"(hart));
  if (hart < 1 || hart > RCV_HARTS) return 2;
  t = table[hart - 1];
  b = buf[hart - 1];
  csr_set(hart);
  seed = RCV_SEED + hart * RCV_SEED_STEP;
  crc32_build_table(t);
  for (unsigned i = 0; i < RCV_BUF_BYTES; i++) {
    seed = seed * 1664525u + 1013904223u;
    b[i] = (unsigned char)(seed >> 24);
  }
  for (unsigned pass = 0; pass < PASSES; pass++) {
#ifdef RCV_PASS_WRITE
    csr_pass_write(hart);
#endif
    IDSCP_MARK(hart) = pass;
    for (unsigned r = 0; r < REPEAT; r++) {
      unsigned c = crc32_table(t, b, RCV_BUF_BYTES, 0);
      if (r != 0 && c != crc) fail = 1;
      crc = c;
    }
    bad |= csr_check(hart);
    results[hart - 1][pass] = crc;
  }
  IDSCP_MARK(hart) = PASSES;
  CSR_WRITE(mie, 0u);
  __asm__ volatile("csrc mstatus, %0" : : "r"(RCV_MSTATUS_MPIE));
  for (unsigned pass = 0; pass < PASSES; pass++) {
    if (results[hart - 1][pass] != crc) fail = 1;
  }
  if (crc != crc32_bitwise(b, RCV_BUF_BYTES, 0)) fail = 1;
  check = crc32_table(t, check_str, sizeof(check_str), 0);
  if (bad != 0) check = ~check;
  IDSCP_MBOX_AUX(hart) = crc;
  IDSCP_MBOX_RESULT(hart) = check;
  IDSCP_MBOX_DONE(hart) = IDSCP_DONE_MAGIC;
  return fail | (check != IDSCP_CRC32_CHECK);
}
