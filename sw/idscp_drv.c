/* idscp_drv.c: register sequences of the Idaho-SCP driver (see idscp_drv.h). */
#include "idscp_drv.h"

/* Without a clear a record changes at most five times, so the two B_STATUS reads agree after at
 * most six passes; the bound only guards against a record cleared and refilled meanwhile. */
#define IDSCP_EMU_READ_PASSES 8u

unsigned idscp_emu_read(unsigned bank, idscp_err_record_t *rec) {
  unsigned s = IDSCP_REG(IDSCP_EMU_BASE, IDSCP_EMU_B_STATUS(bank));
  unsigned pass;
  for (pass = 0; pass < IDSCP_EMU_READ_PASSES; pass++) {
    unsigned again;
    rec->addr = IDSCP_REG(IDSCP_EMU_BASE, IDSCP_EMU_B_ADDR(bank));
    rec->syndrome =
        IDSCP_REG(IDSCP_EMU_BASE, IDSCP_EMU_B_SYNDROME(bank)) & IDSCP_EMU_B_SYNDROME_MASK;
    again = IDSCP_REG(IDSCP_EMU_BASE, IDSCP_EMU_B_STATUS(bank));
    if (again == s) break;
    s = again;
  }
  rec->status = s;
  rec->valid = (s & IDSCP_EMU_B_STATUS_VALID_MASK) >> IDSCP_EMU_B_STATUS_VALID_SHIFT;
  rec->sev = (s & IDSCP_EMU_B_STATUS_SEV_MASK) >> IDSCP_EMU_B_STATUS_SEV_SHIFT;
  rec->src = (s & IDSCP_EMU_B_STATUS_SRC_MASK) >> IDSCP_EMU_B_STATUS_SRC_SHIFT;
  rec->hart = (s & IDSCP_EMU_B_STATUS_HART_MASK) >> IDSCP_EMU_B_STATUS_HART_SHIFT;
  rec->overflow = (s & IDSCP_EMU_B_STATUS_OVERFLOW_MASK) >> IDSCP_EMU_B_STATUS_OVERFLOW_SHIFT;
  rec->seq = (s & IDSCP_EMU_B_STATUS_SEQ_MASK) >> IDSCP_EMU_B_STATUS_SEQ_SHIFT;
  return rec->valid;
}

unsigned idscp_emu_take(unsigned bank, idscp_err_record_t *rec) {
  idscp_emu_read(bank, rec);
  if (rec->valid || rec->overflow) idscp_emu_clear_rec(bank, rec);
  return rec->valid;
}

/* Push engine of idscp_ctq_broadcast and idscp_ctq_push_n (control core, RV32E registers).
 * Costs that shape it (control core, `make test TESTS=cc_directed`): a register store issues
 * every cycle, a TCM load costs about two, a load after a register store waits about two more,
 * a STATUS read stops the core for about six cycles, a taken branch or jump costs five or six.
 * So the words go in groups of IDSCP_CTQ_GROUP (eight registers: t2, a5, s0, s1, t1, ra, a0,
 * a4; four with a queue of four entries): a group loads its words, then stores them back to
 * back to PUSH. The push block holds the groups of one full queue, addressed from a1 = the
 * address after the round's last word (position P of the block loads from 4 * (P - entries),
 * fixed offsets), with the CONFIG write after the first group's loads: a broadcast of at least
 * a queue's worth enters the block at its top, so that its words are loaded before CONFIG and
 * the transfer starts with back-to-back pushes into the queue that the accepted CONFIG emptied.
 * A refill round moves one group: its words are loaded first, then STATUS is read until the
 * level leaves room for a group (or the transfer stops), and the round branches to the last
 * group's stores. A shorter broadcast enters the block at the loads of the group that leaves its
 * whole groups to the end. Words left that fill no group are pushed one at a time once all of
 * them fit. Registers besides the group: a1 word pointer, a2 words left, a3 the CTQ block, t0
 * CONFIG and STATUS; ra, s0 and s1 are saved on the stack. The block's code addresses are fixed
 * (8 bytes a word): no compressed instructions. */
#if IDSCP_CTQ_ENTRIES >= 8u
#define IDSCP_CTQ_GROUP 8u
#define IDSCP_CTQ_ASM_LOADS(off)              \
  "  lw t2, " off "(a1)\n"                    \
  "  lw a5, " off " + 4(a1)\n"                \
  "  lw s0, " off " + 8(a1)\n"                \
  "  lw s1, " off " + 12(a1)\n"               \
  "  lw t1, " off " + 16(a1)\n"               \
  "  lw ra, " off " + 20(a1)\n"               \
  "  lw a0, " off " + 24(a1)\n"               \
  "  lw a4, " off " + 28(a1)\n"
#define IDSCP_CTQ_ASM_STORES \
  "  sw t2, %[push](a3)\n"   \
  "  sw a5, %[push](a3)\n"   \
  "  sw s0, %[push](a3)\n"   \
  "  sw s1, %[push](a3)\n"   \
  "  sw t1, %[push](a3)\n"   \
  "  sw ra, %[push](a3)\n"   \
  "  sw a0, %[push](a3)\n"   \
  "  sw a4, %[push](a3)\n"
#else
#define IDSCP_CTQ_GROUP 4u
#define IDSCP_CTQ_ASM_LOADS(off)              \
  "  lw t2, " off "(a1)\n"                    \
  "  lw a5, " off " + 4(a1)\n"                \
  "  lw s0, " off " + 8(a1)\n"                \
  "  lw s1, " off " + 12(a1)\n"
#define IDSCP_CTQ_ASM_STORES \
  "  sw t2, %[push](a3)\n"   \
  "  sw a5, %[push](a3)\n"   \
  "  sw s0, %[push](a3)\n"   \
  "  sw s1, %[push](a3)\n"
#endif
_Static_assert(IDSCP_CTQ_ENTRIES % IDSCP_CTQ_GROUP == 0u, "the queue holds whole push groups");
_Static_assert(IDSCP_CTQ_ENTRIES <= 16u, "block offsets within the load immediate");

/* STATUS in t0, then t0 = its level, or negative when the transfer is not running (70). */
#define IDSCP_CTQ_ASM_LEVEL               \
  "  lw t0, %[status](a3)\n"              \
  "  andi t0, t0, %[busy] | %[level]\n"   \
  "  addi t0, t0, -%[busy]\n"             \
  "  bltz t0, 70f\n"

unsigned __attribute__((naked, noinline, section(".text.idscp_ctq_broadcast")))
idscp_ctq_broadcast(unsigned mask, const unsigned *words, unsigned n) {
  __asm__ volatile(
      "  .option push\n"
      "  .option norvc\n"
      "  addi sp, sp, -16\n"
      "  sw ra, 0(sp)\n"
      "  sw s0, 4(sp)\n"
      "  sw s1, 8(sp)\n"
      "  li a3, %[base]\n"
      /* A running transfer: no CONFIG (it would be refused). */
      "  lw t0, %[status](a3)\n"
      "  andi t0, t0, %[busy]\n"
      "  bnez t0, 92f\n"
      /* t0 = CONFIG: mask, count n, broadcast. */
      "  andi t0, a0, %[cfg_mask]\n"
      "  slli t1, a2, 16\n"
      "  srli t1, t1, 16 - %[cfg_count_shift]\n"
      "  or t0, t0, t1\n"
      "  li t1, %[cfg_bcast]\n"
      "  or t0, t0, t1\n"
      "  sltiu t1, a2, %[entries]\n"
      "  bnez t1, 20f\n"
      "  addi a2, a2, -%[entries]\n"
      "  addi a1, a1, 4 * %[entries]\n"
      /* The push block: the first group's loads, CONFIG, its stores, the other groups. */
      "30:\n" IDSCP_CTQ_ASM_LOADS("-4 * %[entries]")
      "  sw t0, %[config](a3)\n"
      "34:\n" IDSCP_CTQ_ASM_STORES
      "  .set idscp_ctq_off_, 4 * (%[group] - %[entries])\n"
      "  .rept %[entries] / %[group] - 1\n" IDSCP_CTQ_ASM_LOADS("idscp_ctq_off_")
      "34:\n" IDSCP_CTQ_ASM_STORES
      "  .set idscp_ctq_off_, idscp_ctq_off_ + 4 * %[group]\n"
      "  .endr\n"
      "39:\n"
      "  beqz a2, 60f\n"
      /* A refill round: one group, loaded before the STATUS reads. */
      "32:\n"
      "  sltiu t0, a2, %[group]\n"
      "  bnez t0, 50f\n"
      "  addi a2, a2, -%[group]\n" IDSCP_CTQ_ASM_LOADS("0")
      "  addi a1, a1, 4 * %[group]\n"
      "33:\n" IDSCP_CTQ_ASM_LEVEL
      "  addi t0, t0, -(%[entries] - %[group] + 1)\n"
      "  bltz t0, 34b\n"
      "  j 33b\n"
      /* Fewer words than a group: once all fit, one at a time. */
      "50:\n"
      "  beqz a2, 60f\n"
      "  li ra, %[entries]\n"
      "  sub ra, ra, a2\n"
      "52:\n" IDSCP_CTQ_ASM_LEVEL
      "  blt ra, t0, 52b\n"
      "51:\n"
      "  lw t2, 0(a1)\n"
      "  sw t2, %[push](a3)\n"
      "  addi a1, a1, 4\n"
      "  addi a2, a2, -1\n"
      "  bnez a2, 51b\n"
      /* Every word pushed: STATUS once more for the sticky overflow bit. */
      "60:\n"
      "  lw t0, %[status](a3)\n"
      "  srli a0, t0, %[ovf_shift]\n"
      "  andi a0, a0, 1\n"
      "  j 80f\n"
      /* The transfer stopped running before the last word. */
      "70:\n"
      "  lw t0, %[status](a3)\n"
      "  srli a0, t0, %[ovf_shift]\n"
      "  andi a0, a0, 1\n"
      "  ori a0, a0, %[stopped]\n"
      "  j 80f\n"
      /* A broadcast shorter than the queue: CONFIG, then its whole groups from the loads of the
       * group that leaves them to the end of the block (never the first: fewer words than the
       * queue), then the words that fill no group. */
      "20:\n"
      "  andi t1, a2, -%[group]\n"
      "  sub a2, a2, t1\n"
      "  slli a4, t1, 2\n"
      "  add a1, a1, a4\n"
      "  sw t0, %[config](a3)\n"
      "  beqz t1, 50b\n"
      "  slli a4, a4, 1\n"
      "  lla t1, 39b\n"
      "  sub t1, t1, a4\n"
      "  jr t1\n"
      "92:\n"
      "  li a0, %[busy_ret]\n"
      "80:\n"
      "  lw ra, 0(sp)\n"
      "  lw s0, 4(sp)\n"
      "  lw s1, 8(sp)\n"
      "  addi sp, sp, 16\n"
      "  ret\n"
      /* idscp_ctq_push_n(words, n): the refill rounds alone. */
      "  .globl idscp_ctq_push_n\n"
      "  .type idscp_ctq_push_n, @function\n"
      "idscp_ctq_push_n:\n"
      "  addi sp, sp, -16\n"
      "  sw ra, 0(sp)\n"
      "  sw s0, 4(sp)\n"
      "  sw s1, 8(sp)\n"
      "  mv a2, a1\n"
      "  mv a1, a0\n"
      "  li a3, %[base]\n"
      "  j 39b\n"
      "  .size idscp_ctq_push_n, . - idscp_ctq_push_n\n"
      "  .option pop\n"
      :
      : [base] "i"(IDSCP_CTQ_BASE), [entries] "i"(IDSCP_CTQ_ENTRIES),
        [group] "i"(IDSCP_CTQ_GROUP), [config] "i"(IDSCP_CTQ_CONFIG),
        [push] "i"(IDSCP_CTQ_PUSH), [status] "i"(IDSCP_CTQ_STATUS),
        [busy] "i"(IDSCP_CTQ_STATUS_BUSY_MASK), [level] "i"(IDSCP_CTQ_STATUS_LEVEL_MASK),
        [ovf_shift] "i"(11), [cfg_mask] "i"(IDSCP_CTQ_CONFIG_MASK_MASK),
        [cfg_count_shift] "i"(IDSCP_CTQ_CONFIG_COUNT_SHIFT),
        [cfg_bcast] "i"(IDSCP_CTQ_CONFIG_BROADCAST_MASK), [stopped] "i"(IDSCP_CTQ_PUSH_STOPPED),
        [busy_ret] "i"(IDSCP_CTQ_PUSH_BUSY));
}
_Static_assert(IDSCP_CTQ_STATUS_OVERFLOW_MASK == (1u << 11), "overflow bit of STATUS");
_Static_assert(IDSCP_CTQ_PUSH_OVERFLOW == 1u, "overflow result bit");
_Static_assert(IDSCP_CTQ_CONFIG_COUNT_MASK == (0xFFFFu << IDSCP_CTQ_CONFIG_COUNT_SHIFT),
               "16-bit word count");

#if !defined(__riscv_32e)
/* The wait: mie = the hand-over interrupt alone with mstatus.MIE = 0, so that WFI wakes when the
 * hart's first word is valid without taking the interrupt (a wake with mip bit 16 clear, which
 * WFI allows, waits again). The pops are x0-relative loads of the fast page; word 0 passes
 * through x31 into mepc before x31's own word is popped last; mie is cleared before MRET. */
#define IDSCP_CTQ_ASM_POP(r) "  lw " #r ", %[pop](x0)\n"
void __attribute__((naked, noreturn, section(".text.idscp_ctq_restore"))) idscp_ctq_restore(void) {
  __asm__ volatile(
      "  .option push\n"
      "  .option norvc\n"
      "  csrci mstatus, %[mstatus_mie]\n"
      "  li t1, %[handover]\n"
      "  csrw mie, t1\n"
      "1:\n"
      "  wfi\n"
      "  csrr t0, mip\n"
      "  and t0, t0, t1\n"
      "  beqz t0, 1b\n" IDSCP_CTQ_ASM_POP(x31)
      "  csrw mepc, x31\n"
      "  csrw mie, x0\n" IDSCP_CTQ_ASM_POP(x1) IDSCP_CTQ_ASM_POP(x2) IDSCP_CTQ_ASM_POP(x3)
      IDSCP_CTQ_ASM_POP(x4) IDSCP_CTQ_ASM_POP(x5) IDSCP_CTQ_ASM_POP(x6) IDSCP_CTQ_ASM_POP(x7)
      IDSCP_CTQ_ASM_POP(x8) IDSCP_CTQ_ASM_POP(x9) IDSCP_CTQ_ASM_POP(x10) IDSCP_CTQ_ASM_POP(x11)
      IDSCP_CTQ_ASM_POP(x12) IDSCP_CTQ_ASM_POP(x13) IDSCP_CTQ_ASM_POP(x14)
      IDSCP_CTQ_ASM_POP(x15) IDSCP_CTQ_ASM_POP(x16) IDSCP_CTQ_ASM_POP(x17)
      IDSCP_CTQ_ASM_POP(x18) IDSCP_CTQ_ASM_POP(x19) IDSCP_CTQ_ASM_POP(x20)
      IDSCP_CTQ_ASM_POP(x21) IDSCP_CTQ_ASM_POP(x22) IDSCP_CTQ_ASM_POP(x23)
      IDSCP_CTQ_ASM_POP(x24) IDSCP_CTQ_ASM_POP(x25) IDSCP_CTQ_ASM_POP(x26)
      IDSCP_CTQ_ASM_POP(x27) IDSCP_CTQ_ASM_POP(x28) IDSCP_CTQ_ASM_POP(x29)
      IDSCP_CTQ_ASM_POP(x30) IDSCP_CTQ_ASM_POP(x31)
      "  mret\n"
      "  .option pop\n"
      :
      : [pop] "i"(IDSCP_FP_X0_CTQ_POP), [mstatus_mie] "i"(IDSCP_MSTATUS_MIE_MASK),
        [handover] "i"(1u << (IDSCP_MIP_LOCAL_BASE + IDSCP_CMP_LOCAL_CTQ)));
}
_Static_assert(IDSCP_CTQ_CTX_WORDS == 32u, "the restore pops x1..x31 and the pc");
#endif

unsigned idscp_ctq_wait_done(unsigned max_polls) {
  unsigned i;
  for (i = 0; i < max_polls; i++) {
    if (idscp_ctq_status() & IDSCP_CTQ_STATUS_DONE_MASK) return 1u;
  }
  return 0u;
}

unsigned idscp_rc_wait_done(unsigned mask, unsigned max_polls) {
  unsigned i;
  unsigned done_bits = mask << IDSCP_RC_EVENT_DONE_SHIFT;
  unsigned timeout_bits = mask << IDSCP_RC_EVENT_TIMEOUT_SHIFT;
  for (i = 0; i < max_polls; i++) {
    unsigned ev = idscp_rc_event();
    if ((ev & done_bits) == done_bits) {
      idscp_rc_clear_event(done_bits);
      return (ev & timeout_bits) == 0u;
    }
  }
  return 0u;
}

unsigned idscp_rc_restart_harts(unsigned mask, unsigned pc, unsigned max_polls) {
  unsigned h;
  for (h = 1; h <= IDSCP_MAX_CMP_HARTS; h++) {
    if ((mask >> h) & 1u) idscp_rc_set_restart_pc(h, pc);
  }
  idscp_rc_clear_event(mask << IDSCP_RC_EVENT_DONE_SHIFT);
  idscp_rc_restart(mask);
  return idscp_rc_wait_done(mask, max_polls);
}

void idscp_wdt_configure(unsigned stage1, unsigned stage2, unsigned monitor, unsigned lock) {
  IDSCP_REG(IDSCP_WDT_BASE, IDSCP_WDT_STAGE1) = stage1;
  IDSCP_REG(IDSCP_WDT_BASE, IDSCP_WDT_STAGE2) = stage2;
  IDSCP_REG(IDSCP_WDT_BASE, IDSCP_WDT_MONITOR) = monitor;
  idscp_wdt_kick();
  IDSCP_REG(IDSCP_WDT_BASE, IDSCP_WDT_CTRL) =
      IDSCP_WDT_CTRL_ENABLE_MASK | (lock ? IDSCP_WDT_CTRL_LOCK_MASK : 0u);
}

unsigned idscp_wdt_reset_cause_take(void) {
  unsigned cause = IDSCP_REG(IDSCP_WDT_BASE, IDSCP_WDT_RESET_CAUSE);
  /* Write one to clear: the value read clears its own bits, and any 1 in the count field
   * clears the count. */
  IDSCP_REG(IDSCP_WDT_BASE, IDSCP_WDT_RESET_CAUSE) = cause;
  return cause;
}

void idscp_intc_set_edge(unsigned src, unsigned edge) {
  volatile unsigned *r = &IDSCP_REG(IDSCP_INTC_BASE,
                                    IDSCP_INTC_EDGE(src / IDSCP_INTC_SOURCES_PER_WORD));
  unsigned bit = 1u << (src % IDSCP_INTC_SOURCES_PER_WORD);
  *r = edge ? (*r | bit) : (*r & ~bit);
}

static volatile unsigned *intc_enable_reg(unsigned target, unsigned src) {
  return (src < IDSCP_INTC_SOURCES_PER_WORD)
             ? &IDSCP_REG(IDSCP_INTC_BASE, IDSCP_INTC_T_ENABLE_LO(target))
             : &IDSCP_REG(IDSCP_INTC_BASE, IDSCP_INTC_T_ENABLE_HI(target));
}

void idscp_intc_enable(unsigned target, unsigned src) {
  volatile unsigned *r = intc_enable_reg(target, src);
  *r = *r | (1u << (src % IDSCP_INTC_SOURCES_PER_WORD));
}

void idscp_intc_disable(unsigned target, unsigned src) {
  volatile unsigned *r = intc_enable_reg(target, src);
  *r = *r & ~(1u << (src % IDSCP_INTC_SOURCES_PER_WORD));
}

unsigned long long idscp_timer_mtime(void) {
  unsigned hi;
  unsigned lo;
  unsigned hi2;
  /* Read high, low, high again: a carry between the reads shows as a changed high word. */
  do {
    hi = IDSCP_REG(IDSCP_TIMER_BASE, IDSCP_TIMER_MTIME_HI);
    lo = IDSCP_REG(IDSCP_TIMER_BASE, IDSCP_TIMER_MTIME_LO);
    hi2 = IDSCP_REG(IDSCP_TIMER_BASE, IDSCP_TIMER_MTIME_HI);
  } while (hi != hi2);
  return ((unsigned long long)hi << 32) | lo;
}

void idscp_timer_set_cmp(unsigned hart, unsigned long long cmp) {
  IDSCP_REG(IDSCP_TIMER_BASE, IDSCP_TIMER_MTIMECMP_HI(hart)) = 0xFFFFFFFFu;
  IDSCP_REG(IDSCP_TIMER_BASE, IDSCP_TIMER_MTIMECMP_LO(hart)) = (unsigned)cmp;
  IDSCP_REG(IDSCP_TIMER_BASE, IDSCP_TIMER_MTIMECMP_HI(hart)) = (unsigned)(cmp >> 32);
}
