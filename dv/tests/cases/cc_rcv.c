/* cc_rcv.c: control-core firmware of the recovery tests (rcv_test.h). Maps segment 8 (0x8000_0000)
 * as cacheable memory, segment 9 (0x9000_0000) as device memory and segment 10 (0xA000_0000) as
 * normal non-cacheable memory, all open to the compute harts, clears the mailbox words of each
 * hart of CMP_HARTS (bit h = hart h), sets their restart PC to RCV_CMP_ENTRY and serves the
 * testbench's commands (private-segment writes and reads: rollback commands, register-file
 * injections, recovery and watchdog registers; the start of the harts) until RCV_OP_FINISH.
 * Meanwhile it takes every EMU record: rollback records are counted, an escalation record restarts
 * its hart through the context queue (rcv_test.h). After FINISH it waits for every started hart's
 * done word (taking records meanwhile) and checks its result word (the CRC32 check value).
 * Built with RCV_WB (a write-back D-cache configuration), segment 8 is cacheable write-back
 * (SEG bit 20), and after the harts are done the firmware runs the D-cache's flush-all command
 * (register chapter: DC_CTRL[4], enable and prefetch bits kept) and waits until DC_CTRL[8]
 * (busy) reads 0, so that memory holds every store of the harts when it writes its verdict.
 * Returns 0 when every check held, else the RCV_FAIL_* code. */
#include "idscp_sw.h"
#include "idscp_drv.h"
#include "rcv_test.h"

#ifndef CMP_HARTS
#define CMP_HARTS 0x1Eu
#endif

#define MAX_POLLS 200000u
#ifdef RCV_WB
#define SEG8_WB_ATTR IDSCP_SEG_ENTRY_WB_MASK
#else
#define SEG8_WB_ATTR 0u
#endif
#define SEG8_VALUE (0x008u | IDSCP_SEG_CACHEABLE | IDSCP_SEG_CMP_ENABLE | SEG8_WB_ATTR)
#define SEG9_VALUE (0x009u | IDSCP_SEG_DEVICE | IDSCP_SEG_CMP_ENABLE)
#define SEG10_VALUE (0x00Au | IDSCP_SEG_CMP_ENABLE)
#define ERR_SRC_RCV 17u

static unsigned ctx[IDSCP_CTQ_CTX_WORDS];
static unsigned fail;

/* Restart of hart h from its program's start through the context queue. */
static void restart_hart(unsigned h) {
  unsigned i;
  RCV_STAGE = RCV_STAGE | (1u << h);
  ctx[0] = RCV_CMP_ENTRY;
  for (i = 1; i < IDSCP_CTQ_CTX_WORDS; i++) ctx[i] = 0;
  /* A restart that ended by the quiesce time-out still restarted the hart: the context is sent
   * either way, so that the hart does not wait for it forever. */
  if (!idscp_rc_restart_harts(1u << h, RCV_RESTORE_PC, MAX_POLLS)) fail = RCV_FAIL_RESTART;
  if (idscp_ctq_broadcast(1u << h, ctx, IDSCP_CTQ_CTX_WORDS) != 0u ||
      !idscp_ctq_wait_done(MAX_POLLS)) {
    fail = RCV_FAIL_CTQ;
    return;
  }
  RCV_RESTARTS = RCV_RESTARTS + 1u;
}

static void take_records(void) {
  unsigned b;
  idscp_err_record_t rec;
  for (b = 0; b < IDSCP_EMU_MAX_BANKS; b++) {
    while (idscp_emu_take(b, &rec)) {
      if (rec.src != ERR_SRC_RCV) continue;
      if (rec.sev == IDSCP_SEV_CORRECTED) {
        RCV_LAST_STATUS = rec.status;
        RCV_LAST_ADDR = rec.addr;
        RCV_CE_RECORDS = RCV_CE_RECORDS + 1u;
      } else {
        RCV_LAST_STATUS = rec.status;
        RCV_LAST_ADDR = rec.addr;
        RCV_UE_RECORDS = RCV_UE_RECORDS + 1u;
        if (rec.hart >= 1u && ((CMP_HARTS >> rec.hart) & 1u)) restart_hart(rec.hart);
      }
    }
  }
}

/* Performs one command; returns 1 for FINISH. */
static unsigned serve(unsigned cmd) {
  volatile unsigned *reg = (volatile unsigned *)RCV_ADDR;
  switch (cmd & RCV_OP_MASK) {
    case RCV_OP_WRITE:
      *reg = RCV_DATA;
      break;
    case RCV_OP_READ:
      RCV_REPLY = *reg;
      break;
    case RCV_OP_START:
      idscp_rc_set_run(CMP_HARTS);
      break;
    case RCV_OP_FINISH:
      return 1u;
    default:
      break;
  }
  return 0u;
}

int main(void) {
  unsigned h;
  unsigned finished = 0;
  IDSCP_SEG(8) = SEG8_VALUE;
  IDSCP_SEG(9) = SEG9_VALUE;
  IDSCP_SEG(10) = SEG10_VALUE;
  if (IDSCP_SEG(8) != SEG8_VALUE || IDSCP_SEG(9) != SEG9_VALUE || IDSCP_SEG(10) != SEG10_VALUE)
    return RCV_FAIL_SEG;
  RCV_CE_RECORDS = 0;
  RCV_UE_RECORDS = 0;
  RCV_RESTARTS = 0;
  RCV_STAGE = 0;
  for (h = 1; h < 8; h++) {
    if ((CMP_HARTS >> h) & 1u) {
      IDSCP_MBOX_DONE(h) = 0;
      IDSCP_MBOX_RESULT(h) = 0;
      IDSCP_MBOX_EXIT(h) = 0;
      idscp_rc_set_restart_pc(h, RCV_CMP_ENTRY);
    }
  }
  while (!finished) {
    unsigned cmd = RCV_CMD;
    if (cmd != 0u) {
      finished = serve(cmd);
      RCV_CMD = 0;
    }
    take_records();
  }
  for (h = 1; h < 8; h++) {
    if ((CMP_HARTS >> h) & 1u) {
      while (IDSCP_MBOX_DONE(h) != IDSCP_DONE_MAGIC) take_records();
      if (IDSCP_MBOX_RESULT(h) != IDSCP_CRC32_CHECK) return RCV_FAIL_RESULT;
    }
  }
  take_records();
#ifdef RCV_WB
  {
    volatile unsigned *dc_ctrl = &IDSCP_REG32(IDSCP_STATUS_BASE + IDSCP_STATUS_DC_CTRL);
    unsigned keep = IDSCP_STATUS_DC_CTRL_ENABLE_MASK | IDSCP_STATUS_DC_CTRL_PREFETCH_MASK;
    *dc_ctrl = keep | IDSCP_STATUS_DC_CTRL_FLUSH_ALL_MASK;
    while (*dc_ctrl & IDSCP_STATUS_DC_CTRL_BUSY_MASK) {
    }
  }
#endif
  return (int)fail;
}
