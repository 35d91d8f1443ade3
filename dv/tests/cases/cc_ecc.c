/* cc_ecc.c: control-core firmware of the TCM error test under the control core (top_cc_ecc,
 * server-main, no compute hart; constants of cc_ecc_test.h; expected values from
 * doc/units/ctrl_core.rst (Traps and interrupts: a response with poison is a load access fault,
 * cause 5, mtval = address, rd not written; a faulted fetch block is an instruction access
 * fault, cause 1, mtval = pc), doc/units/tcm.rst (SECDED and poison, Error injection: the next
 * write of the RAM takes the flip; event address and severity) and doc/units/emu.rst (record
 * banks of server-main: ITCM bank 0, DTCM bank 1; B_CE_COUNT).
 * Twelve cases: the DTCM and the ITCM, one and two flipped bits, and the instruction that uses
 * the affected value right behind it, behind one other instruction and behind two.
 * DTCM: the injection is armed, the word stored, then a load probe of cc_ecc_probes.S loads it
 * and adds and stores the value. ITCM: the injection is armed, the first word of a code snippet
 * ("addi a0, x0, ECC_IMM", then the gap, "add t1, a0, a0", stores of t1 and a0 to the sink,
 * "ret") is stored into the ITCM, then the rest, FENCE.I, and the snippet is called.
 * One bit: the right value, no trap, one corrected event in the bank (B_CE_COUNT + 1, record
 * corrected, hart 0, the word's address, no overflow). Two bits: the fault of the chapter with
 * its mtval and mepc, the register and the sink keep their earlier values, an uncorrected
 * record with the address and B_CE_COUNT unchanged. Every word is rewritten clean after its
 * case. Returns 0 when every check held, else 16 * case + check (case 1..12); the values seen
 * go to the mailbox. */
#include "idscp_sw.h"
#include "idscp_drv.h"
#include "cc_ecc_test.h"

#define MAX_POLLS 2000u
#define INJ_REG(k) IDSCP_REG32(IDSCP_INJ_BASE + 4u * (k))
#define INJ_ARMED IDSCP_INJ_ENTRY_ARMED_MASK
#define INJ_TWO IDSCP_INJ_ENTRY_TWO_MASK
#define BANK_ITCM IDSCP_EMU_BANK8_ITCM
#define BANK_DTCM IDSCP_EMU_BANK8_DTCM
#define CAUSE_INSN_ACCESS 1u
#define CAUSE_LOAD_ACCESS 5u

/* RV32 encodings of the snippet (registers x6 t1, x7 t2, x10 a0, x11 a1). */
#define ENC_ADDI(rd, rs1, imm) \
  ((((unsigned)(imm)&0xFFFu) << 20) | ((rs1) << 15) | ((rd) << 7) | 0x13u)
#define ENC_ADD(rd, a, b) (((b) << 20) | ((a) << 15) | ((rd) << 7) | 0x33u)
#define ENC_SW(rs2, rs1, imm) \
  (((((unsigned)(imm) >> 5) & 0x7Fu) << 25) | ((rs2) << 20) | ((rs1) << 15) | (2u << 12) | \
   (((unsigned)(imm)&0x1Fu) << 7) | 0x23u)
#define ENC_RET 0x00008067u

typedef unsigned (*probe_t)(volatile unsigned *word, volatile unsigned *sink);
typedef unsigned (*snippet_t)(unsigned a0, volatile unsigned *sink);

extern unsigned ecc_load0(volatile unsigned *, volatile unsigned *);
extern unsigned ecc_load1(volatile unsigned *, volatile unsigned *);
extern unsigned ecc_load2(volatile unsigned *, volatile unsigned *);
extern char ecc_load0_lw[];
extern char ecc_load1_lw[];
extern char ecc_load2_lw[];
extern char ecc_trap[];

static volatile unsigned *const trap_rec = (volatile unsigned *)ECC_TRAP_REC;
static volatile unsigned *const dword = (volatile unsigned *)ECC_DTCM_WORD;
static volatile unsigned *const sink = (volatile unsigned *)ECC_SINK;
static volatile unsigned *const snippet = (volatile unsigned *)ECC_ITCM_SNIPPET;

static unsigned inj_value(unsigned two, unsigned bit_a, unsigned bit_b) {
  return INJ_ARMED | (two ? INJ_TWO : 0u) | (bit_a << IDSCP_INJ_ENTRY_BIT_A_SHIFT) |
         (two ? (bit_b << IDSCP_INJ_ENTRY_BIT_B_SHIFT) : 0u);
}

static int arm(unsigned k, unsigned v) {
  INJ_REG(k) = v;
  return INJ_REG(k) == v;
}

/* The armed injection is taken by the next write of the RAM: armed reads 0 afterwards. */
static int inj_done(unsigned k) {
  unsigned n;
  for (n = 0; n < MAX_POLLS && (INJ_REG(k) & INJ_ARMED); n++) {
  }
  return (INJ_REG(k) & INJ_ARMED) == 0u;
}

static void clear_bank(unsigned bank) {
  idscp_err_record_t rec;
  unsigned n;
  for (n = 0; n < 8u && idscp_emu_take(bank, &rec); n++) {
  }
}

/* Waits for the bank's record and checks it: severity, source, hart 0, address, no overflow
 * (a second event would set it). */
static int record_ok(unsigned bank, unsigned sev, unsigned src, unsigned addr) {
  idscp_err_record_t rec;
  unsigned n;
  for (n = 0; n < MAX_POLLS && !idscp_emu_read(bank, &rec); n++) {
  }
  IDSCP_MBOX_AUX(ECC_AUX_STATUS) = rec.status;
  IDSCP_MBOX_AUX(ECC_AUX_ADDR) = rec.addr;
  return rec.valid && rec.sev == sev && rec.src == src && rec.hart == 0u && rec.addr == addr &&
         !rec.overflow;
}

static int trap_ok(unsigned count_before, unsigned cause, unsigned tval, unsigned epc) {
  return trap_rec[0] == count_before + 1u && trap_rec[1] == cause && trap_rec[2] == tval &&
         trap_rec[3] == epc;
}

/* Returns 0 or the number of the failed check (1..15). */
static int dtcm_case(unsigned two, unsigned gap) {
  static const probe_t probes[3] = {ecc_load0, ecc_load1, ecc_load2};
  static char *const lw_pc[3] = {ecc_load0_lw, ecc_load1_lw, ecc_load2_lw};
  unsigned ce0;
  unsigned traps0;
  unsigned got;
  unsigned expect;
  clear_bank(BANK_DTCM);
  ce0 = idscp_emu_ce_count(BANK_DTCM);
  traps0 = trap_rec[0];
  sink[0] = 0u;
  sink[1] = 0u;
  if (!arm(IDSCP_INJ_DTCM0,
           inj_value(two, two ? ECC_DTCM_BIT2A : ECC_DTCM_BIT1, ECC_DTCM_BIT2B)))
    return 1;
  *dword = ECC_LOAD_VALUE;
  if (!inj_done(IDSCP_INJ_DTCM0)) return 2;
  got = probes[gap](dword, sink);
  IDSCP_MBOX_AUX(ECC_AUX_GOT) = got;
  expect = two ? ECC_SENTINEL : ECC_LOAD_VALUE;
  if (got != expect) return 3;
  if (sink[0] != 2u * expect || sink[1] != expect) return 4;
  if (two) {
    if (!trap_ok(traps0, CAUSE_LOAD_ACCESS, ECC_DTCM_WORD, (unsigned)lw_pc[gap])) return 5;
  } else if (trap_rec[0] != traps0) {
    return 6;
  }
  if (!record_ok(BANK_DTCM, two ? IDSCP_SEV_UNCORRECTED : IDSCP_SEV_CORRECTED, IDSCP_ERR_SRC_DTCM,
                 ECC_DTCM_WORD))
    return 7;
  IDSCP_MBOX_AUX(ECC_AUX_CE_DELTA) = idscp_emu_ce_count(BANK_DTCM) - ce0;
  if (idscp_emu_ce_count(BANK_DTCM) != ce0 + (two ? 0u : 1u)) return 8;
  *dword = 0u;
  return 0;
}

static int itcm_case(unsigned two, unsigned gap) {
  unsigned words[8];
  unsigned n = 0;
  unsigned i;
  unsigned ce0;
  unsigned traps0;
  unsigned got;
  words[n++] = ENC_ADDI(10u, 0u, ECC_IMM);
  for (i = 0; i < gap; i++) words[n++] = ENC_ADDI(7u, 7u, 1);
  words[n++] = ENC_ADD(6u, 10u, 10u);
  words[n++] = ENC_SW(6u, 11u, 0);
  words[n++] = ENC_SW(10u, 11u, 4);
  words[n++] = ENC_RET;
  clear_bank(BANK_ITCM);
  ce0 = idscp_emu_ce_count(BANK_ITCM);
  traps0 = trap_rec[0];
  sink[0] = 0u;
  sink[1] = 0u;
  if (!arm(IDSCP_INJ_ITCM, inj_value(two, two ? ECC_ITCM_BIT2A : ECC_ITCM_BIT1, ECC_ITCM_BIT2B)))
    return 1;
  snippet[0] = words[0];
  if (!inj_done(IDSCP_INJ_ITCM)) return 2;
  for (i = 1; i < n; i++) snippet[i] = words[i];
  /* FENCE.I (the toolchain's rv32emc_zicsr has no Zifencei mnemonic). */
  __asm__ volatile(".insn i 0x0F, 1, x0, x0, 0" : : : "memory");
  got = ((snippet_t)ECC_ITCM_SNIPPET)(ECC_SENTINEL, sink);
  IDSCP_MBOX_AUX(ECC_AUX_GOT) = got;
  if (two) {
    if (got != ECC_SENTINEL) return 3;
    if (sink[0] != 0u || sink[1] != 0u) return 4;
    if (!trap_ok(traps0, CAUSE_INSN_ACCESS, ECC_ITCM_SNIPPET, ECC_ITCM_SNIPPET)) return 5;
  } else {
    if (got != ECC_IMM) return 3;
    if (sink[0] != 2u * ECC_IMM || sink[1] != ECC_IMM) return 4;
    if (trap_rec[0] != traps0) return 6;
  }
  if (!record_ok(BANK_ITCM, two ? IDSCP_SEV_UNCORRECTED : IDSCP_SEV_CORRECTED, IDSCP_ERR_SRC_ITCM,
                 ECC_ITCM_SNIPPET))
    return 7;
  IDSCP_MBOX_AUX(ECC_AUX_CE_DELTA) = idscp_emu_ce_count(BANK_ITCM) - ce0;
  if (idscp_emu_ce_count(BANK_ITCM) != ce0 + (two ? 0u : 1u)) return 8;
  snippet[0] = words[0];
  return 0;
}

int main(void) {
  unsigned c = 0;
  unsigned two;
  unsigned gap;
  int r;
  trap_rec[0] = 0u;
  __asm__ volatile("csrw mtvec, %0" : : "r"(ecc_trap));
  for (two = 0; two < 2u; two++) {
    for (gap = 0; gap < 3u; gap++) {
      c++;
      IDSCP_MBOX_AUX(ECC_AUX_CASE) = c;
      r = dtcm_case(two, gap);
      if (r) return (int)(16u * c) + r;
      c++;
      IDSCP_MBOX_AUX(ECC_AUX_CASE) = c;
      r = itcm_case(two, gap);
      if (r) return (int)(16u * c) + r;
    }
  }
  IDSCP_MBOX_AUX(ECC_AUX_CASE) = 0u;
  return 0;
}
