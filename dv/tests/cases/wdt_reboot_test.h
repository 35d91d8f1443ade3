/* wdt_reboot_test.h: constants shared by the firmware wdt_reboot_cc.c and the testbench class
 * idscp_top_wdt_reboot_test (test top_wdt_reboot). RESET_CAUSE fields from the watchdog
 * chapter (doc/units/wdt.rst): [31] STAGE2, bit h MISSED, [23:16] COUNT. */
#ifndef WDT_REBOOT_TEST_H
#define WDT_REBOOT_TEST_H

#define WDT_RB_STAGE1 150u   /* clk_aon cycles */
#define WDT_RB_STAGE2 400u
#define WDT_RB_MONITOR 0x6u  /* harts 1 and 2: never started, no heartbeat */

#define WDT_RB_PHASE_CONFIG 0x91u /* first boot: watchdog configured and locked */
#define WDT_RB_PHASE_WAIT 0x92u   /* first boot: waiting for the watchdog reset */
#define WDT_RB_PHASE_CAUSE 0x93u  /* second boot: RESET_CAUSE checked */
#define WDT_RB_PHASE_END 0x9Fu

/* Mailbox words IDSCP_MBOX_AUX(k) of the second boot. */
#define WDT_RB_AUX_CAUSE 0u   /* RESET_CAUSE read after the reboot */
#define WDT_RB_AUX_STATUS 1u  /* STATUS read after the reboot */
#define WDT_RB_AUX_CLEARED 2u /* RESET_CAUSE after the clear */

#endif
