/* dbg_muldiv_cc.c: control-core firmware of the test top_dbg_muldiv (constants of
 * dbg_muldiv_test.h). DBGM_ITERS iterations, each of the eight M operations (MUL, MULH, MULHSU,
 * MULHU, DIV, DIVU, REM, REMU) on two operands from a 32-bit LFSR; every eighth iteration
 * divides by zero, the next one divides -2^31 by -1 and the next one by a divisor of at most 12
 * bits. Every result is folded into a checksum (rotate left by 5, XOR, add the iteration
 * number), which goes to IDSCP_MBOX_AUX(DBGM_AUX_SUM) with the iteration count in
 * IDSCP_MBOX_AUX(DBGM_AUX_ITERS); main returns 0. The testbench computes the checksum on its
 * own. Each operation is one instruction (inline assembly), so the retire stream holds every
 * multiply and divide. */
#include "idscp_sw.h"
#include "dbg_muldiv_test.h"

#define M_OP(insn, a, b)                                                  \
  ({                                                                      \
    unsigned r_;                                                          \
    __asm__ volatile(insn " %0, %1, %2" : "=r"(r_) : "r"(a), "r"(b));     \
    r_;                                                                   \
  })

static unsigned lfsr(unsigned s) { return (s >> 1) ^ ((0u - (s & 1u)) & DBGM_POLY); }

static unsigned fold(unsigned acc, unsigned r, unsigned i) {
  return (((acc << 5) | (acc >> 27)) ^ r) + i;
}

int main(void) {
  unsigned s = DBGM_SEED;
  unsigned acc = 0;
  unsigned i;
  for (i = 0; i < DBGM_ITERS; i++) {
    unsigned a;
    unsigned b;
    s = lfsr(s);
    a = s;
    s = lfsr(s);
    b = s;
    if ((i & 7u) == 0u) b = 0u;
    if ((i & 7u) == 1u) {
      a = 0x80000000u;
      b = 0xFFFFFFFFu;
    }
    if ((i & 7u) == 2u) b >>= 20;
    acc = fold(acc, M_OP("mul", a, b), i);
    acc = fold(acc, M_OP("mulh", a, b), i);
    acc = fold(acc, M_OP("mulhsu", a, b), i);
    acc = fold(acc, M_OP("mulhu", a, b), i);
    acc = fold(acc, M_OP("div", a, b), i);
    acc = fold(acc, M_OP("divu", a, b), i);
    acc = fold(acc, M_OP("rem", a, b), i);
    acc = fold(acc, M_OP("remu", a, b), i);
  }
  IDSCP_MBOX_AUX(DBGM_AUX_SUM) = acc;
  IDSCP_MBOX_AUX(DBGM_AUX_ITERS) = i;
  return 0;
}
