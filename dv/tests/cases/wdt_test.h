/* wdt_test.h: constants shared by the control-core firmware (cc_wdt.c) and the compute program
 * (wdt_cmp.c) of the watchdog test, and by its testbench (dv/unit/top_wdt/ holds the same
 * numbers). Hart 1 runs from ITCM offset 0x2000 (link_cmp_itcm.ld) in server-main and, built
 * with WDT_BRINGUP_MIN (4 KB ITCM), from cacheable external memory (link_cmp_ext.ld; the firmware
 * maps segment 8). Both harts of the test exist in both configurations. */
#ifndef WDT_TEST_H
#define WDT_TEST_H

#define WDT_HART 1u
#define WDT_IDLE_HART 2u /* monitored in the directed phase, never started: its flag stays 0 */
#ifdef WDT_BRINGUP_MIN
#define WDT_CMP_ENTRY 0x80000000u
#else
#define WDT_CMP_ENTRY 0x00002000u
#endif

/* Work of hart 1: WDT_ITERATIONS steps of sum = sum * WDT_MUL + (i ^ WDT_XOR), a heartbeat and
 * a delay after each; in its first run it hangs (no more heartbeats) before step WDT_HANG_AT.
 * Its checkpoint (steps done, sum) is the known-good context it resumes from after a restart. */
#define WDT_ITERATIONS 24u
#define WDT_HANG_AT 8u
#define WDT_MUL 33u
#define WDT_XOR 0x5Au
#define WDT_SUM_INIT 0x1234u
#define WDT_DELAY_LOOPS 20u

/* Limits in clk_aon cycles (one clk_aon cycle = four clk_core cycles). */
#define WDT_STAGE1_RUN 150u
#define WDT_STAGE2_RUN 1000000u
#define WDT_STAGE1_SWEEP 24u
#define WDT_STAGE2_END 200u
#define WDT_CORE_PER_AON 4u
/* Directed phase: kicks at intervals swept in core-cycle steps around the stage-1 period (the
 * start allows for the firmware loop and the kick's register access, about 8 clk_aon cycles). */
#define WDT_SWEEP_TRIALS 64u
#define WDT_SWEEP_LIMITS 2u
#define WDT_SWEEP_START_CORE ((WDT_STAGE1_SWEEP - 12u) * WDT_CORE_PER_AON)

/* Phase markers of the control core (IDSCP_MARK(0)). */
#define WDT_PHASE_RUN 0xA1u
#define WDT_PHASE_SWEEP 0xA2u
#define WDT_PHASE_STAGE2 0xA3u
#define WDT_PHASE_END 0xAFu

#endif
