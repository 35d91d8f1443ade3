/* idscp_drv.h: small driver of the Idaho-SCP register blocks for both cores (RV32EMC control
 * core, RV32IMAC compute harts). No libc; register accesses are volatile 32-bit loads and
 * stores. Single-register operations are static inline here; sequences live in idscp_drv.c,
 * which every program that uses the driver links.
 * Blocks of the private segment (run controller, watchdog, context queue, TCM configuration,
 * segment table, error injection) are reached only by the control core; a compute hart uses
 * the shared segment (interrupt controller target block of its own hart id, timer compare and
 * software interrupt of its own hart, EMU reads) and its fast page. */
#ifndef IDSCP_DRV_H
#define IDSCP_DRV_H

#include "idscp_regs.h"

#define IDSCP_REG(base, off) IDSCP_MMIO32((base) + (off))

/* ------------------------------------------------------------------ CSR access */
#define IDSCP_CSR_READ(csr)                                 \
  ({                                                        \
    unsigned idscp_v_;                                      \
    __asm__ volatile("csrr %0, " #csr : "=r"(idscp_v_));    \
    idscp_v_;                                               \
  })
#define IDSCP_CSR_WRITE(csr, v) __asm__ volatile("csrw " #csr ", %0" : : "r"(v) : "memory")
#define IDSCP_CSR_SET(csr, v) __asm__ volatile("csrs " #csr ", %0" : : "r"(v) : "memory")
#define IDSCP_CSR_CLEAR(csr, v) __asm__ volatile("csrc " #csr ", %0" : : "r"(v) : "memory")

static inline unsigned idscp_hart_id(void) { return IDSCP_CSR_READ(mhartid); }
static inline void idscp_irq_global_enable(void) { IDSCP_CSR_SET(mstatus, IDSCP_MSTATUS_MIE_MASK); }
static inline void idscp_irq_global_disable(void) {
  IDSCP_CSR_CLEAR(mstatus, IDSCP_MSTATUS_MIE_MASK);
}
static inline void idscp_wfi(void) { __asm__ volatile("wfi" : : : "memory"); }
static inline void idscp_fence(void) { __asm__ volatile("fence" : : : "memory"); }

/* ------------------------------------------------------------------ error management unit */
typedef struct {
  unsigned status; /* raw B_STATUS */
  unsigned addr;
  unsigned syndrome;
  unsigned valid;
  unsigned sev;
  unsigned src;
  unsigned hart;
  unsigned overflow;
  unsigned seq; /* record sequence number of the read */
} idscp_err_record_t;

static inline unsigned idscp_emu_summary(void) {
  return IDSCP_REG(IDSCP_EMU_BASE, IDSCP_EMU_SUMMARY);
}
static inline unsigned idscp_emu_status(unsigned bank) {
  return IDSCP_REG(IDSCP_EMU_BASE, IDSCP_EMU_B_STATUS(bank));
}
/* Clears valid and overflow (W1C) of the record that B_STATUS read as status: the write carries
 * that read's sequence number. If the record changed after that read, the clear is stale: the
 * hardware ignores it and counts it in EMU_STALE_CLEARS, and the new record stays valid. Every
 * clear of the driver goes through here with a value the caller read; there is no clear of
 * whatever the record holds at the time of the write. */
static inline void idscp_emu_clear_seq(unsigned bank, unsigned status) {
  IDSCP_REG(IDSCP_EMU_BASE, IDSCP_EMU_B_STATUS(bank)) =
      IDSCP_EMU_B_STATUS_VALID_MASK | IDSCP_EMU_B_STATUS_OVERFLOW_MASK |
      (status & IDSCP_EMU_B_STATUS_SEQ_MASK);
}
/* Clears the record read into rec by idscp_emu_read (loss free, see idscp_emu_clear_seq). */
static inline void idscp_emu_clear_rec(unsigned bank, const idscp_err_record_t *rec) {
  idscp_emu_clear_seq(bank, rec->status);
}
/* Stale B_STATUS clears of all banks since reset (saturating at 0xFFFF). */
static inline unsigned idscp_emu_stale_clears(void) {
  return IDSCP_REG(IDSCP_EMU_BASE, IDSCP_EMU_STALE_CLEARS) & IDSCP_EMU_STALE_CLEARS_MASK;
}
static inline unsigned idscp_emu_ce_count(unsigned bank) {
  return IDSCP_REG(IDSCP_EMU_BASE, IDSCP_EMU_B_CE_COUNT(bank)) & IDSCP_EMU_B_CE_COUNT_MASK;
}
static inline void idscp_emu_set_ce_count(unsigned bank, unsigned count) {
  IDSCP_REG(IDSCP_EMU_BASE, IDSCP_EMU_B_CE_COUNT(bank)) = count & IDSCP_EMU_B_CE_COUNT_MASK;
}
static inline void idscp_emu_set_threshold(unsigned bank, unsigned thresh) {
  IDSCP_REG(IDSCP_EMU_BASE, IDSCP_EMU_B_CE_THRESH(bank)) = thresh & IDSCP_EMU_B_CE_THRESH_MASK;
}
/* ctrl: IDSCP_EMU_B_CTRL_*_MASK bits (record and threshold interrupt, uncorrected output). */
static inline void idscp_emu_set_ctrl(unsigned bank, unsigned ctrl) {
  IDSCP_REG(IDSCP_EMU_BASE, IDSCP_EMU_B_CTRL(bank)) = ctrl;
}
static inline unsigned idscp_emu_ctrl(unsigned bank) {
  return IDSCP_REG(IDSCP_EMU_BASE, IDSCP_EMU_B_CTRL(bank));
}
/* Reads bank's record into rec: B_STATUS, B_ADDR, B_SYNDROME, then B_STATUS again, repeated
 * until both B_STATUS reads agree (same sequence number: address and syndrome belong to the
 * record). Returns the valid bit. */
unsigned idscp_emu_read(unsigned bank, idscp_err_record_t *rec);
/* Read and clear without loss: reads bank's record into rec and, when it is valid or has
 * overflow set, clears it with its sequence number. Returns the valid bit of rec. A record that
 * changed between the read and the clear stays valid (the clear is stale) and is returned by the
 * next call, so a loop `while (idscp_emu_take(b, &rec)) handle(&rec);` sees every record; a
 * record whose overflow was set in between is returned again with overflow set. */
unsigned idscp_emu_take(unsigned bank, idscp_err_record_t *rec);

/* ------------------------------------------------------------------ error injection */
static inline unsigned idscp_inj_read(unsigned array) {
  return IDSCP_REG(IDSCP_INJ_BASE, IDSCP_INJ_ENTRY(array));
}
/* Arms array's next write to flip codeword bit bit_a. */
static inline void idscp_inj_arm(unsigned array, unsigned bit_a) {
  IDSCP_REG(IDSCP_INJ_BASE, IDSCP_INJ_ENTRY(array)) =
      IDSCP_INJ_ENTRY_ARMED_MASK | ((bit_a << IDSCP_INJ_ENTRY_BIT_A_SHIFT) &
                                    IDSCP_INJ_ENTRY_BIT_A_MASK);
}
/* Arms array's next write to flip codeword bits bit_a and bit_b (double-bit error). */
static inline void idscp_inj_arm2(unsigned array, unsigned bit_a, unsigned bit_b) {
  IDSCP_REG(IDSCP_INJ_BASE, IDSCP_INJ_ENTRY(array)) =
      IDSCP_INJ_ENTRY_ARMED_MASK | IDSCP_INJ_ENTRY_TWO_MASK |
      ((bit_a << IDSCP_INJ_ENTRY_BIT_A_SHIFT) & IDSCP_INJ_ENTRY_BIT_A_MASK) |
      ((bit_b << IDSCP_INJ_ENTRY_BIT_B_SHIFT) & IDSCP_INJ_ENTRY_BIT_B_MASK);
}
static inline void idscp_inj_disarm(unsigned array) {
  IDSCP_REG(IDSCP_INJ_BASE, IDSCP_INJ_ENTRY(array)) = 0;
}
static inline unsigned idscp_inj_armed(unsigned array) {
  return idscp_inj_read(array) & IDSCP_INJ_ENTRY_ARMED_MASK;
}

/* ------------------------------------------------------------------ context transfer queue */
static inline unsigned idscp_ctq_config_value(unsigned mask, unsigned count, unsigned broadcast) {
  return ((mask << IDSCP_CTQ_CONFIG_MASK_SHIFT) & IDSCP_CTQ_CONFIG_MASK_MASK) |
         ((count << IDSCP_CTQ_CONFIG_COUNT_SHIFT) & IDSCP_CTQ_CONFIG_COUNT_MASK) |
         (broadcast ? IDSCP_CTQ_CONFIG_BROADCAST_MASK : 0u);
}
/* Starts a transfer of count words to the harts of mask (bit h = hart h). */
static inline void idscp_ctq_configure(unsigned mask, unsigned count, unsigned broadcast) {
  IDSCP_REG(IDSCP_CTQ_BASE, IDSCP_CTQ_CONFIG) = idscp_ctq_config_value(mask, count, broadcast);
}
/* Entries of the queue of the configuration the program runs on (16 in server-main, 4 in
 * bringup-min). Define it before including this header; the default is the smallest shipped
 * queue, which is correct on every configuration. */
#ifndef IDSCP_CTQ_ENTRIES
#define IDSCP_CTQ_ENTRIES 4u
#endif
/* Pushes one word without a check. A push to a full queue is refused: the store gets a bus
 * error, the word is not queued and STATUS.overflow is set. Check idscp_ctq_room() first. */
static inline void idscp_ctq_push(unsigned word) {
  IDSCP_REG(IDSCP_CTQ_BASE, IDSCP_CTQ_PUSH) = word;
}
/* Aborts the transfer (also clears STATUS.overflow). */
static inline void idscp_ctq_abort(void) {
  IDSCP_REG(IDSCP_CTQ_BASE, IDSCP_CTQ_CMD) = IDSCP_CTQ_CMD_ABORT_MASK;
}
static inline void idscp_ctq_clear_overflow(void) {
  IDSCP_REG(IDSCP_CTQ_BASE, IDSCP_CTQ_CMD) = IDSCP_CTQ_CMD_CLR_OVERFLOW_MASK;
}
static inline unsigned idscp_ctq_status(void) {
  return IDSCP_REG(IDSCP_CTQ_BASE, IDSCP_CTQ_STATUS);
}
static inline unsigned idscp_ctq_level(void) {
  return (idscp_ctq_status() & IDSCP_CTQ_STATUS_LEVEL_MASK) >> IDSCP_CTQ_STATUS_LEVEL_SHIFT;
}
/* Free entries now (pops only add to it until the next push). */
static inline unsigned idscp_ctq_room(void) {
  unsigned level = idscp_ctq_level();
  return (level < IDSCP_CTQ_ENTRIES) ? IDSCP_CTQ_ENTRIES - level : 0u;
}
/* 1 when a push was refused on a full queue since the last clear or abort. */
static inline unsigned idscp_ctq_overflow(void) {
  return (idscp_ctq_status() & IDSCP_CTQ_STATUS_OVERFLOW_MASK) != 0u;
}
/* Results of idscp_ctq_push_n and idscp_ctq_broadcast (0: every word pushed, no overflow). */
#define IDSCP_CTQ_PUSH_OVERFLOW 0x1u /* STATUS.overflow is set: a push was refused */
#define IDSCP_CTQ_PUSH_STOPPED 0x2u  /* the transfer stopped running before the last word */
#define IDSCP_CTQ_PUSH_BUSY 0x4u     /* broadcast: a transfer was running, no CONFIG written */
/* Pushes n words of words[] into the running transfer: reads STATUS, pushes as many words as
 * the level leaves room for, and reads STATUS again, until every word is pushed or the
 * transfer is no longer running (aborted). Waits for room while the destinations pop (the
 * level a STATUS read returns counts every earlier push, and pops only lower it until the next
 * push, so no push finds the queue full). Reads STATUS once more after the last push. Returns 0
 * or IDSCP_CTQ_PUSH_OVERFLOW / _STOPPED from the last STATUS read. Control core only. */
unsigned idscp_ctq_push_n(const unsigned *words, unsigned n);
/* Broadcast of n words of words[] to the compute harts of mask (bit h = hart h, harts that
 * exist): reads STATUS and returns IDSCP_CTQ_PUSH_BUSY without writing anything while a
 * transfer runs; else writes CONFIG (broadcast, mask, count n), pushes the first
 * IDSCP_CTQ_ENTRIES words at once (an accepted CONFIG empties the queue) and the rest as
 * idscp_ctq_push_n does. Returns as idscp_ctq_push_n: a refused CONFIG (bad mask) or an abort
 * gives IDSCP_CTQ_PUSH_STOPPED, and the pushes of the round under way then are answered with
 * errors (bus-error interrupt). The first words are loaded before the CONFIG write, so the
 * transfer starts with back-to-back pushes. Both routines are in the section
 * .text.idscp_ctq_broadcast (a linker script may place it at any halfword; no alignment
 * directive); their push block is entered at fixed offsets and is assembled without compressed
 * instructions. Control core only (registers x1..x15). */
unsigned idscp_ctq_broadcast(unsigned mask, const unsigned *words, unsigned n);
/* Waits until the transfer is done (STATUS.done) or max_polls reads passed; returns done. */
unsigned idscp_ctq_wait_done(unsigned max_polls);

/* Compute-hart side: the fast page (top 2 KB, reachable from x0). */
static inline unsigned idscp_fp_ctq_pop(void) {
  unsigned v;
  __asm__ volatile("lw %0, %1(x0)" : "=r"(v) : "i"(IDSCP_FP_X0_CTQ_POP) : "memory");
  return v;
}
static inline unsigned idscp_fp_ctq_avail(void) {
  unsigned v;
  __asm__ volatile("lw %0, %1(x0)" : "=r"(v) : "i"(IDSCP_FP_X0_CTQ_STATUS) : "memory");
  return v;
}
static inline void idscp_fp_heartbeat(void) {
  __asm__ volatile("sw x0, %0(x0)" : : "i"(IDSCP_FP_X0_HEARTBEAT) : "memory");
}
/* Words of a hart context: word 0 the resume pc, word i (1..31) the value of x<i>. */
#define IDSCP_CTQ_CTX_WORDS 32u
#if !defined(__riscv_32e)
/* Context restore of a compute hart (machine mode, RV32I registers): waits in WFI with mie = the
 * hand-over interrupt alone and mstatus.MIE = 0 (the interrupt wakes the hart, rising when the
 * hart's first word of a transfer is valid, and is not taken), pops IDSCP_CTQ_CTX_WORDS words
 * (word 0 into mepc, words 1..31 into x1..x31), clears mie and returns to word 0 with MRET
 * (mstatus.MIE = MPIE). Never returns; nothing of the caller's state survives. Call it before
 * or after the control core starts the transfer, or from the hand-over interrupt's handler (the
 * interrupt stays pending until the hart's first pop). Only the hand-over interrupt wakes it:
 * other interrupts stay pending for the resumed context. In the section .text.idscp_ctq_restore
 * (a linker script may place it at any halfword; no alignment directive). */
void idscp_ctq_restore(void) __attribute__((noreturn));
#endif

/* ------------------------------------------------------------------ run controller */
static inline void idscp_rc_set_restart_pc(unsigned hart, unsigned pc) {
  IDSCP_REG(IDSCP_RC_BASE, IDSCP_RC_RESTART_PC(hart)) = pc;
}
static inline void idscp_rc_set_run(unsigned mask) {
  IDSCP_REG(IDSCP_RC_BASE, IDSCP_RC_RUN) = mask;
}
static inline unsigned idscp_rc_run(void) { return IDSCP_REG(IDSCP_RC_BASE, IDSCP_RC_RUN); }
/* Starts the restart sequence of the harts of mask (W1S). */
static inline void idscp_rc_restart(unsigned mask) {
  IDSCP_REG(IDSCP_RC_BASE, IDSCP_RC_RESTART) = mask;
}
static inline unsigned idscp_rc_event(void) { return IDSCP_REG(IDSCP_RC_BASE, IDSCP_RC_EVENT); }
static inline void idscp_rc_clear_event(unsigned bits) {
  IDSCP_REG(IDSCP_RC_BASE, IDSCP_RC_EVENT) = bits;
}
static inline unsigned idscp_rc_hart_status(unsigned hart) {
  return IDSCP_REG(IDSCP_RC_BASE, IDSCP_RC_STATUS(hart));
}
/* Waits for the restart-done event of every hart of mask and clears those events; returns 1,
 * or 0 after max_polls reads (or when a quiesce time-out of one of them is reported). */
unsigned idscp_rc_wait_done(unsigned mask, unsigned max_polls);
/* Restart PC, restart command and wait for done, for the harts of mask. */
unsigned idscp_rc_restart_harts(unsigned mask, unsigned pc, unsigned max_polls);

/* ------------------------------------------------------------------ watchdog */
static inline void idscp_wdt_kick(void) { IDSCP_REG(IDSCP_WDT_BASE, IDSCP_WDT_KICK) = 0; }
static inline unsigned idscp_wdt_status(void) {
  return IDSCP_REG(IDSCP_WDT_BASE, IDSCP_WDT_STATUS);
}
static inline void idscp_wdt_clear_status(unsigned bits) {
  IDSCP_REG(IDSCP_WDT_BASE, IDSCP_WDT_STATUS) = bits;
}
static inline unsigned idscp_wdt_flags(void) { return IDSCP_REG(IDSCP_WDT_BASE, IDSCP_WDT_FLAGS); }
/* Limits (clk_aon cycles) and monitored harts; enable (and lock when lock is set) last. */
void idscp_wdt_configure(unsigned stage1, unsigned stage2, unsigned monitor, unsigned lock);
/* Reads RESET_CAUSE and clears what it read (the stage-2 bit, the missed-heartbeat bits and,
 * when it was not 0, the count); returns the value read. Called once after boot: a watchdog
 * reset between the read and the write cannot occur, as it would reset the caller. */
unsigned idscp_wdt_reset_cause_take(void);

/* ------------------------------------------------------------------ interrupt controller */
static inline void idscp_intc_set_prio(unsigned src, unsigned prio) {
  IDSCP_REG(IDSCP_INTC_BASE, IDSCP_INTC_PRIO(src)) = prio & IDSCP_INTC_PRIO_PRIO_MASK;
}
void idscp_intc_set_edge(unsigned src, unsigned edge);
void idscp_intc_enable(unsigned target, unsigned src);
void idscp_intc_disable(unsigned target, unsigned src);
static inline void idscp_intc_set_threshold(unsigned target, unsigned thresh) {
  IDSCP_REG(IDSCP_INTC_BASE, IDSCP_INTC_T_THRESHOLD(target)) = thresh & IDSCP_INTC_T_THRESHOLD_MASK;
}
static inline void idscp_intc_set_enables(unsigned target, unsigned lo, unsigned hi) {
  IDSCP_REG(IDSCP_INTC_BASE, IDSCP_INTC_T_ENABLE_LO(target)) = lo;
  IDSCP_REG(IDSCP_INTC_BASE, IDSCP_INTC_T_ENABLE_HI(target)) = hi;
}
/* Claim: returns the raw claim word ([31] valid, [5:0] source). */
static inline unsigned idscp_intc_claim(unsigned target) {
  return IDSCP_REG(IDSCP_INTC_BASE, IDSCP_INTC_T_CLAIM(target));
}
static inline void idscp_intc_complete(unsigned target, unsigned src) {
  IDSCP_REG(IDSCP_INTC_BASE, IDSCP_INTC_T_CLAIM(target)) = src & IDSCP_INTC_T_CLAIM_SRC_MASK;
}
static inline unsigned idscp_intc_pending(unsigned word) {
  return IDSCP_REG(IDSCP_INTC_BASE, IDSCP_INTC_PENDING(word));
}

/* ------------------------------------------------------------------ timer */
unsigned long long idscp_timer_mtime(void);
/* Sets hart's compare so that the low word never passes the target while the high word is
 * written (high word all ones first). */
void idscp_timer_set_cmp(unsigned hart, unsigned long long cmp);
static inline void idscp_timer_set_msip(unsigned hart, unsigned value) {
  IDSCP_REG(IDSCP_TIMER_BASE, IDSCP_TIMER_MSIP(hart)) = value & IDSCP_TIMER_MSIP_MSIP_MASK;
}

/* ------------------------------------------------------------------ segment table */
static inline void idscp_seg_set(unsigned seg, unsigned value) {
  IDSCP_REG(IDSCP_SEG_BASE, IDSCP_SEG_ENTRY(seg)) = value;
}
static inline unsigned idscp_seg_get(unsigned seg) {
  return IDSCP_REG(IDSCP_SEG_BASE, IDSCP_SEG_ENTRY(seg));
}
/* Timed-out ID table of the AXI manager: entries in use, full flag, held slots. */
static inline unsigned idscp_axim_xtab_state(void) {
  return IDSCP_REG(IDSCP_SEG_BASE, IDSCP_SEG_XTAB);
}
/* Retires every entry of the timed-out ID table and every held slot. Only after the SoC has
 * reset the path to the subordinates that did not answer: a late response of a retired ID
 * would otherwise reach a new transaction with the same ID. */
static inline void idscp_axim_xtab_retire(void) {
  IDSCP_REG(IDSCP_SEG_BASE, IDSCP_SEG_XTAB) = IDSCP_SEG_XTAB_RETIRE_MASK;
}

#endif
