/* seu_cc.c: supervision firmware of the control core for the single-event-upset campaign.
 * Maps segment 8 (cacheable, compute program) and 9 (device) as cc_boot.c does, computes its
 * own CRC32 (SEU_LOG_CC_CRC), starts compute harts 1..4 at SEU_CMP_ENTRY with the watchdog
 * monitoring them, then supervises until every hart is done:
 *   - EMU error handler (polled in the supervision loop): reads each valid record bank
 *     (SUMMARY), logs the record (count, source mask, overflow) and clears it;
 *   - watchdog: kicks only when every monitored hart's heartbeat flag is set (FLAGS), so a
 *     hart that stops sending heartbeats lets stage 1 expire;
 *   - recovery: a stage-1 time-out of hart h restarts h from its known-good context (mailbox
 *     words cleared, run-controller RESTART with restart PC SEU_CMP_ENTRY); at most
 *     SEU_MAX_RESTARTS per hart, after which the hart is abandoned;
 *   - a hart that wrote its done word leaves the monitored set.
 * Sweep, when every hart is done or abandoned (the end of the workload): SEU_SWEEP_GO tells the
 * compute harts to read their register files and the D-cache; the control core starts the
 * I-cache check walk (IC_CTRL), runs a scrubber pass over the TCM words the campaign draws from
 * (every ITCM row, the first 4 KB of DTCM bank 0; SECDED checked on every read), waits for the
 * walk and the harts' SEU_SWEPT words (SEU_SWEEP_POLLS polls; a hart stopped by a register-file
 * parity error never answers), services the EMU once more and writes SEU_SWEEP_STATUS.
 * Verdict: 0 when every hart's result word is the CRC32 check value, 4 otherwise, 5 when a
 * hart was abandoned; STATUS.VOTER is logged last. */
#include "seu_test.h"
#include "idscp_drv.h"
#include "crc32.h"

#define SEG8_VALUE (0x008u | IDSCP_SEG_CACHEABLE | IDSCP_SEG_CMP_ENABLE)
#define SEG9_VALUE (0x009u | IDSCP_SEG_DEVICE | IDSCP_SEG_CMP_ENABLE)
/* Watchdog stage 1 in clk_aon cycles (4 clk_core cycles each): well above the longest gap
 * between two heartbeats of a hart plus one supervision-loop turn; stage 2 never. */
#define SEU_WDT_STAGE1 3000u
#define SEU_WDT_STAGE2 0xFFFFFFFFu
#define SEU_MAX_RESTARTS 2u
#define SEU_RESTART_POLLS 2000u

static unsigned char cc_buf[SEU_CC_BYTES];

static void emu_service(void) {
  unsigned summary = idscp_emu_summary() & IDSCP_EMU_SUMMARY_VALID_MASK;
  for (unsigned bank = 0; summary != 0; bank++, summary >>= 1) {
    idscp_err_record_t rec;
    if (!(summary & 1u)) continue;
    /* Read and clear with the record's sequence number: a record that changes in between stays
     * valid for the next turn. */
    if (idscp_emu_take(bank, &rec)) {
      SEU_LOG(SEU_LOG_EMU_RECORDS) += 1u;
      SEU_LOG(SEU_LOG_EMU_SOURCES) |= 1u << rec.src;
      if (rec.overflow) SEU_LOG(SEU_LOG_OVERFLOWS) += 1u;
    }
  }
}

/* Scrubber pass of the sweep: the walk starts at ITCM row 0 (its reset position; the workload
 * never enables it) and reads every ITCM row, then DTCM bank 0 from word 0; the pass ends when
 * the walk's next word is at or past SEU_SCRUB_END (the first SEU_SCRUB_DTCM_WORDS words of bank
 * 0 read). The position grows through the pass (ITCM addresses lie below the DTCM's) and moves
 * by one word every two cycles or more, faster than one poll: the poll compares, it does not
 * wait for the exact address.
 * Every word the walk reads is SECDED-checked and an error logged (TCM chapter, Scrubber). The
 * poll reads TCMCFG_SCRUB_POS over the register bus; the walk is granted only in cycles in which
 * no port requests the RAM, and the poll loop's fetches leave it those. */
static void scrub_pass(void) {
  IDSCP_REG(IDSCP_TCMCFG_BASE, IDSCP_TCMCFG_SCRUB) =
      (SEU_SCRUB_INTERVAL << IDSCP_TCMCFG_SCRUB_INTERVAL_SHIFT) | IDSCP_TCMCFG_SCRUB_ENABLE_MASK;
  while (IDSCP_REG(IDSCP_TCMCFG_BASE, IDSCP_TCMCFG_SCRUB_POS) < SEU_SCRUB_END) {
  }
  IDSCP_REG(IDSCP_TCMCFG_BASE, IDSCP_TCMCFG_SCRUB) = 0;
}

static unsigned sweep(unsigned done) {
  unsigned status = 0;
  unsigned polls = 0;
  unsigned h;
  SEU_SWEEP_GO = SEU_SWEEP_MAGIC;
  IDSCP_REG(IDSCP_STATUS_BASE, IDSCP_STATUS_IC_CTRL) =
      IDSCP_STATUS_IC_CTRL_ENABLE_MASK | IDSCP_STATUS_IC_CTRL_CHECK_MASK;
  scrub_pass();
  status |= SEU_SWEPT_TCM;
  for (;;) {
    for (h = SEU_FIRST_HART; h <= SEU_LAST_HART; h++) {
      if (SEU_SWEPT(h) == SEU_SWEEP_MAGIC) status |= 1u << h;
    }
    if (!(IDSCP_REG(IDSCP_STATUS_BASE, IDSCP_STATUS_IC_CTRL) &
          IDSCP_STATUS_IC_CTRL_CHECK_BUSY_MASK)) {
      status |= SEU_SWEPT_IC;
    }
    if (((status & done) == done && (status & SEU_SWEPT_IC)) || ++polls >= SEU_SWEEP_POLLS) break;
  }
  emu_service();
  return status;
}

static void clear_hart_words(unsigned h) {
  IDSCP_MBOX_DONE(h) = 0;
  IDSCP_MBOX_RESULT(h) = 0;
  IDSCP_MBOX_EXIT(h) = 0;
  IDSCP_MBOX_AUX(h) = 0;
}

int main(void) {
  unsigned pending = SEU_HARTS;
  unsigned monitor = SEU_HARTS;
  unsigned restarts[SEU_LAST_HART + 1];
  unsigned seed = SEU_CC_SEED;
  unsigned h;
  unsigned done;
  int verdict = 0;
  IDSCP_SEG(8) = SEG8_VALUE;
  IDSCP_SEG(9) = SEG9_VALUE;
  if (IDSCP_SEG(8) != SEG8_VALUE) return 2;
  if (IDSCP_SEG(9) != SEG9_VALUE) return 3;
  for (unsigned i = 0; i < 8u; i++) SEU_LOG(i) = 0;
  for (unsigned i = 0; i < SEU_CC_BYTES; i++) {
    seed = seu_lcg(seed);
    cc_buf[i] = (unsigned char)(seed >> 24);
  }
  SEU_LOG(SEU_LOG_CC_CRC) = crc32_bitwise(cc_buf, SEU_CC_BYTES, 0);
  SEU_SWEEP_GO = 0;
  SEU_SWEEP_STATUS = 0;
  for (h = SEU_FIRST_HART; h <= SEU_LAST_HART; h++) {
    restarts[h] = 0;
    SEU_SWEPT(h) = 0;
    clear_hart_words(h);
    idscp_rc_set_restart_pc(h, SEU_CMP_ENTRY);
  }
  idscp_wdt_configure(SEU_WDT_STAGE1, SEU_WDT_STAGE2, monitor, 0);
  idscp_rc_set_run(SEU_HARTS);
  while (pending != 0) {
    unsigned timeouts;
    emu_service();
    if ((idscp_wdt_flags() & monitor) == monitor) idscp_wdt_kick();
    timeouts = idscp_wdt_status() & monitor;
    if (timeouts != 0) {
      idscp_wdt_clear_status(timeouts);
      for (h = SEU_FIRST_HART; h <= SEU_LAST_HART; h++) {
        if (!((timeouts >> h) & 1u)) continue;
        if (restarts[h] >= SEU_MAX_RESTARTS) {
          SEU_LOG(SEU_LOG_GAVE_UP) |= 1u << h;
          pending &= ~(1u << h);
          monitor &= ~(1u << h);
          continue;
        }
        restarts[h]++;
        SEU_LOG(SEU_LOG_RESTARTS) += 1u;
        SEU_LOG(SEU_LOG_RESTART_MASK) |= 1u << h;
        clear_hart_words(h);
        if (!idscp_rc_restart_harts(1u << h, SEU_CMP_ENTRY, SEU_RESTART_POLLS)) {
          SEU_LOG(SEU_LOG_GAVE_UP) |= 1u << h;
          pending &= ~(1u << h);
          monitor &= ~(1u << h);
        }
      }
      IDSCP_REG(IDSCP_WDT_BASE, IDSCP_WDT_MONITOR) = monitor;
      idscp_wdt_kick();
    }
    for (h = SEU_FIRST_HART; h <= SEU_LAST_HART; h++) {
      if (((pending >> h) & 1u) && IDSCP_MBOX_DONE(h) == IDSCP_DONE_MAGIC) {
        pending &= ~(1u << h);
        monitor &= ~(1u << h);
        IDSCP_REG(IDSCP_WDT_BASE, IDSCP_WDT_MONITOR) = monitor;
      }
    }
  }
  emu_service();
  done = 0;
  for (h = SEU_FIRST_HART; h <= SEU_LAST_HART; h++) {
    if (IDSCP_MBOX_DONE(h) == IDSCP_DONE_MAGIC) done |= 1u << h;
  }
  SEU_SWEEP_STATUS = sweep(done);
  for (h = SEU_FIRST_HART; h <= SEU_LAST_HART; h++) {
    if (IDSCP_MBOX_RESULT(h) != IDSCP_CRC32_CHECK) verdict = 4;
  }
  if (SEU_LOG(SEU_LOG_GAVE_UP) != 0) verdict = 5;
  SEU_LOG(SEU_LOG_VOTER) = IDSCP_REG(IDSCP_STATUS_BASE, IDSCP_STATUS_VOTER);
  return verdict;
}
