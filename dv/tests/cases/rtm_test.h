/* rtm_test.h: constants shared by the control-core firmware (cc_rtm.c), the compute program
 * (rtm_work.c) of the redundant-thread tests and their testbench (dv/unit/top_rtm/ holds the same
 * numbers). Main configuration only (Cfg.rtm). The firmware serves the command words of
 * rcv_test.h (the same mailbox words and operations).
 * A thread is the work of one hart, or of one pair of harts in redundant-thread mode, which
 * reads the leading hart's id from mhartid; thread t keeps its data at index t - 1. */
#ifndef RTM_TEST_H
#define RTM_TEST_H

#include "rcv_test.h"

/* Registers of the mode (recovery window of the compute-core register block, private segment):
 * RTM_CTRL bit p = pair p (harts 2p + 1 and 2p + 2), RTM_STATUS of pair p. */
#define RTM_CTRL_ADDR (IDSCP_CMPREG_BASE + 0x00Cu)
#define RTM_STATUS_ADDR(p) (IDSCP_CMPREG_BASE + 0x010u + 4u * (p))
#define RTM_PAIRS 2u

#define RTM_THREADS 4u
#define RTM_BUF_BYTES 256u
#define RTM_OUT_WORDS 64u
#define RTM_SEED 0x2468ACE1u
#define RTM_SEED_STEP 0x9E3779B9u
#define RTM_MIX 0x9E3779B9u

/* Data of thread t in cacheable external memory, at fixed addresses that the testbench checks:
 * the CRC32 table, the input buffer, the output words and the pass results. */
#define RTM_EXT_BASE 0x80020000u
#define RTM_EXT_STRIDE 0x1000u
#define RTM_TABLE(t) (RTM_EXT_BASE + RTM_EXT_STRIDE * ((t) - 1u) + 0x000u)
#define RTM_BUF(t) (RTM_EXT_BASE + RTM_EXT_STRIDE * ((t) - 1u) + 0x400u)
#define RTM_OUT(t) (RTM_EXT_BASE + RTM_EXT_STRIDE * ((t) - 1u) + 0x500u)
#define RTM_RESULTS(t) (RTM_EXT_BASE + RTM_EXT_STRIDE * ((t) - 1u) + 0x600u)
/* Interrupt counts of thread t (programs built with RTM_IRQ, rtm_irq.c), written by its trap
 * handler only: [0] timer, [1] software, [2] external interrupts taken, [3] other traps. */
#define RTM_COUNTS(t) (RTM_EXT_BASE + RTM_EXT_STRIDE * ((t) - 1u) + 0x700u)
/* External interrupt source of thread t (edge triggered; the testbench sets its priority and
 * edge bit and pulses its line), the first timer compare (mtime counts clk_core cycles from
 * reset), the timer period and the number of timer interrupts of a thread. */
#define RTM_IRQ_SRC(t) (4u + (t))
#define RTM_TIMER_FIRST 20000u
#define RTM_TIMER_PERIOD 7000u
#define RTM_TIMER_MAX 6u

/* Mismatch program (rtm_mm.S): its two buffers of RTM_MM_WORDS words and its count-down. */
#define RTM_MM_BUF1 0x80030000
#define RTM_MM_BUF2 0x80032000
#define RTM_MM_WORDS 1024
#define RTM_MM_COUNT 4000

/* CSR-address mismatch program (rtm_csr.S): the DTCM word whose value ends its loop (the
 * testbench writes it). */
#define RTM_CSR_FLAG 0x00103100

/* Input buffer of thread t in the DTCM (programs built with RTM_INPUT_DTCM): the testbench
 * rewrites it through the AXI subordinate while the thread reads it. */
#define RTM_IN_DTCM_BASE 0x00102000u
#define RTM_IN_DTCM(t) (RTM_IN_DTCM_BASE + RTM_BUF_BYTES * ((t) - 1u))

/* Words of thread t in the DTCM for its atomics (programs built with RTM_ATOMIC): [0] an
 * AMOADD counter, [1] an LR/SC counter, [2] the target of an SC without a reservation (keeps
 * RTM_AMO_KEEP), [3] an AMOSWAP word. */
#define RTM_AMO_BASE 0x00103000u
#define RTM_AMO(t) (RTM_AMO_BASE + 16u * ((t) - 1u))
#define RTM_AMO_KEEP 0x5C5C0FFEu

/* Mailbox words (IDSCP_MBOX_BASE 0x0010_0800). AUX(t) holds thread t's last buffer CRC and
 * RTM_OUTCRC(t) the CRC32 of its output words after the last pass. */
#define RTM_OUTCRC(t) IDSCP_REG32(IDSCP_MBOX_BASE + 0x40u + 4u * (t))
/* Mismatch records (source ERR_SRC_RTM) taken by the firmware, and the last one. */
#define RTM_MM_RECORDS IDSCP_REG32(IDSCP_MBOX_BASE + 0x90u)
#define RTM_MM_LAST_STATUS IDSCP_REG32(IDSCP_MBOX_BASE + 0x94u)
#define RTM_MM_LAST_ADDR IDSCP_REG32(IDSCP_MBOX_BASE + 0x98u)
#define RTM_MM_LAST_SYNDROME IDSCP_REG32(IDSCP_MBOX_BASE + 0x9Cu)

#endif
