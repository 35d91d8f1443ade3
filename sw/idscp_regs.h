/* idscp_regs.h: register map of the Idaho-SCP complex for software on either core.
 * Block bases, register offsets (bytes from the block base), field masks and shifts, named as in
 * the register chapter (doc/registers.rst); the numbers are those of rtl/pkg/idscp_regmap_pkg.sv
 * and rtl/pkg/idscp_pkg.sv. Naming:
 *   IDSCP_<BLOCK>_BASE                 block base address
 *   IDSCP_<BLOCK>_<REG>                offset of a register (a macro of the index for arrays)
 *   IDSCP_<BLOCK>_<REG>_<FIELD>_SHIFT  lowest bit of a field
 *   IDSCP_<BLOCK>_<REG>_<FIELD>_MASK   mask of a field, in place
 *   IDSCP_MMIO32(addr)                 the 32-bit register at an address
 * Plain C preprocessor definitions only: usable from C and from assembly (no casts outside
 * IDSCP_MMIO32). */
#ifndef IDSCP_REGS_H
#define IDSCP_REGS_H

#define IDSCP_MMIO32(a) (*(volatile unsigned int *)(a))

/* ------------------------------------------------------------------ address map */
#define IDSCP_ITCM_BASE 0x00000000u
#define IDSCP_DTCM_BASE 0x00100000u
#define IDSCP_TCM_WINDOW_BYTES 0x00100000u
#define IDSCP_SHARED_REG_BASE 0x00200000u
#define IDSCP_PRIV_REG_BASE 0x00210000u
#define IDSCP_AXIS_REG_BASE 0x00220000u
#define IDSCP_FAST_PAGE_BASE 0xFFFFF800u
#define IDSCP_SEGMENT_BYTES 0x10000000u
#define IDSCP_NUM_SEGMENTS 16u
#define IDSCP_MAX_CMP_HARTS 7u
#define IDSCP_CTRL_HART_ID 0u

/* Register blocks of the shared segment (all masters). */
#define IDSCP_INTC_BASE (IDSCP_SHARED_REG_BASE + 0x0000u)
#define IDSCP_TIMER_BASE (IDSCP_SHARED_REG_BASE + 0x1000u)
#define IDSCP_EMU_BASE (IDSCP_SHARED_REG_BASE + 0x2000u)
#define IDSCP_STATUS_BASE (IDSCP_SHARED_REG_BASE + 0x3000u)
#define IDSCP_HEARTBEAT_BASE (IDSCP_SHARED_REG_BASE + 0x4000u)
/* Register blocks of the private segment (control core only; read only for EXT and DBG). */
#define IDSCP_RC_BASE (IDSCP_PRIV_REG_BASE + 0x0000u)
#define IDSCP_WDT_BASE (IDSCP_PRIV_REG_BASE + 0x1000u)
#define IDSCP_CTQ_BASE (IDSCP_PRIV_REG_BASE + 0x2000u)
#define IDSCP_TCMCFG_BASE (IDSCP_PRIV_REG_BASE + 0x3000u)
#define IDSCP_SEG_BASE (IDSCP_PRIV_REG_BASE + 0x4000u)
#define IDSCP_INJ_BASE (IDSCP_PRIV_REG_BASE + 0x5000u)
/* Compute-core block: present only with the recovery unit or the performance monitors. */
#define IDSCP_CMPREG_BASE (IDSCP_PRIV_REG_BASE + 0x6000u)
/* Memory self-test results: present only with the memory self-test (read only for every
   master; the debug port sees the same registers at 0x400 + offset, with CTRL and SEL writable). */
#define IDSCP_MBIST_BASE (IDSCP_PRIV_REG_BASE + 0x8000u)

/* ------------------------------------------------------------------ interrupt controller */
#define IDSCP_INTC_PRIO(s) (0x000u + 4u * (s))
#define IDSCP_INTC_PRIO_PRIO_SHIFT 0
#define IDSCP_INTC_PRIO_PRIO_MASK 0x7u
#define IDSCP_INTC_PRIO_MAX 7u
#define IDSCP_INTC_PENDING(w) (0x100u + 4u * (w))
#define IDSCP_INTC_EDGE(w) (0x180u + 4u * (w))
#define IDSCP_INTC_BUSERR 0x1C0u /* bit h: store bus error of hart h (W1C) */
#define IDSCP_INTC_TARGET(t) (0x200u + 0x20u * (t))
#define IDSCP_INTC_T_ENABLE_LO(t) (IDSCP_INTC_TARGET(t) + 0x00u)
#define IDSCP_INTC_T_ENABLE_HI(t) (IDSCP_INTC_TARGET(t) + 0x04u)
#define IDSCP_INTC_T_THRESHOLD(t) (IDSCP_INTC_TARGET(t) + 0x08u)
#define IDSCP_INTC_T_THRESHOLD_MASK 0x7u
#define IDSCP_INTC_T_CLAIM(t) (IDSCP_INTC_TARGET(t) + 0x0Cu)
#define IDSCP_INTC_T_CLAIM_VALID_SHIFT 31
#define IDSCP_INTC_T_CLAIM_VALID_MASK 0x80000000u
#define IDSCP_INTC_T_CLAIM_SRC_SHIFT 0
#define IDSCP_INTC_T_CLAIM_SRC_MASK 0x3Fu
#define IDSCP_INTC_SOURCES_PER_WORD 32u

/* ------------------------------------------------------------------ timer */
#define IDSCP_TIMER_MTIME_LO 0x000u
#define IDSCP_TIMER_MTIME_HI 0x004u
#define IDSCP_TIMER_MTIMECMP_LO(h) (0x100u + 8u * (h))
#define IDSCP_TIMER_MTIMECMP_HI(h) (0x104u + 8u * (h))
#define IDSCP_TIMER_MSIP(h) (0x200u + 4u * (h))
#define IDSCP_TIMER_MSIP_MSIP_MASK 0x1u

/* ------------------------------------------------------------------ error management unit */
#define IDSCP_EMU_BANK_STRIDE 0x40u
#define IDSCP_EMU_B_STATUS(b) (0x00u + IDSCP_EMU_BANK_STRIDE * (b))
#define IDSCP_EMU_B_ADDR(b) (0x04u + IDSCP_EMU_BANK_STRIDE * (b))
#define IDSCP_EMU_B_SYNDROME(b) (0x08u + IDSCP_EMU_BANK_STRIDE * (b))
#define IDSCP_EMU_B_CE_COUNT(b) (0x0Cu + IDSCP_EMU_BANK_STRIDE * (b))
#define IDSCP_EMU_B_CE_THRESH(b) (0x10u + IDSCP_EMU_BANK_STRIDE * (b))
#define IDSCP_EMU_B_CTRL(b) (0x14u + IDSCP_EMU_BANK_STRIDE * (b))
#define IDSCP_EMU_SUMMARY 0x800u
#define IDSCP_EMU_STALE_CLEARS 0x804u /* read only, saturating, cleared by reset only */
#define IDSCP_EMU_STALE_CLEARS_MASK 0xFFFFu
#define IDSCP_EMU_B_STATUS_VALID_SHIFT 0
#define IDSCP_EMU_B_STATUS_VALID_MASK 0x1u
#define IDSCP_EMU_B_STATUS_SEV_SHIFT 1
#define IDSCP_EMU_B_STATUS_SEV_MASK 0x6u
#define IDSCP_EMU_B_STATUS_SRC_SHIFT 3
#define IDSCP_EMU_B_STATUS_SRC_MASK 0xF8u
#define IDSCP_EMU_B_STATUS_HART_SHIFT 8
#define IDSCP_EMU_B_STATUS_HART_MASK 0x700u
#define IDSCP_EMU_B_STATUS_OVERFLOW_SHIFT 11
#define IDSCP_EMU_B_STATUS_OVERFLOW_MASK 0x800u
/* Record sequence number (read only): a clear acts only when it carries the current value. */
#define IDSCP_EMU_B_STATUS_SEQ_SHIFT 16
#define IDSCP_EMU_B_STATUS_SEQ_MASK 0xFF0000u
#define IDSCP_EMU_B_SYNDROME_MASK 0xFFFFu
#define IDSCP_EMU_B_CE_COUNT_MASK 0xFFFFu
#define IDSCP_EMU_B_CE_THRESH_MASK 0xFFFFu
#define IDSCP_EMU_B_CTRL_REC_IE_MASK 0x1u  /* record interrupt enable */
#define IDSCP_EMU_B_CTRL_THR_IE_MASK 0x2u  /* threshold interrupt enable */
#define IDSCP_EMU_B_CTRL_UNC_OE_MASK 0x4u  /* drive the uncorrected output */
#define IDSCP_EMU_B_CTRL_RESET 0x1u
#define IDSCP_EMU_SUMMARY_VALID_SHIFT 0
#define IDSCP_EMU_SUMMARY_VALID_MASK 0xFFu
#define IDSCP_EMU_SUMMARY_THRESH_SHIFT 8
#define IDSCP_EMU_SUMMARY_THRESH_MASK 0xFF00u
#define IDSCP_EMU_MAX_BANKS 8u

/* Severities (err_sev_e). */
#define IDSCP_SEV_CORRECTED 0u
#define IDSCP_SEV_DEFERRED 1u
#define IDSCP_SEV_UNCORRECTED 2u
#define IDSCP_SEV_FATAL 3u
/* Error sources (err_src_e). */
#define IDSCP_ERR_SRC_ITCM 0u
#define IDSCP_ERR_SRC_DTCM 1u
#define IDSCP_ERR_SRC_IC 2u
#define IDSCP_ERR_SRC_DC 3u
#define IDSCP_ERR_SRC_CMP_RF 4u
#define IDSCP_ERR_SRC_CC_VOTER 5u
#define IDSCP_ERR_SRC_CTQ_VOTER 6u
#define IDSCP_ERR_SRC_AXI 7u
#define IDSCP_ERR_SRC_FIREWALL 8u
#define IDSCP_ERR_SRC_WDT 9u
#define IDSCP_ERR_SRC_QUIESCE 10u
#define IDSCP_ERR_SRC_AXIS 11u
#define IDSCP_ERR_SRC_WDT_VOTER 12u
#define IDSCP_ERR_SRC_RC_VOTER 13u
#define IDSCP_ERR_SRC_EMU_VOTER 14u
#define IDSCP_ERR_SRC_INTC_VOTER 15u
#define IDSCP_ERR_SRC_RB_VOTER 16u
#define IDSCP_ERR_SRC_RCV 17u
/* Record bank of each source in server-main (eight banks; Cfg.emu_bank_of_src). */
#define IDSCP_EMU_BANK8_ITCM 0u
#define IDSCP_EMU_BANK8_DTCM 1u
#define IDSCP_EMU_BANK8_IC 2u
#define IDSCP_EMU_BANK8_DC 3u
#define IDSCP_EMU_BANK8_CMP_RF 4u
#define IDSCP_EMU_BANK8_VOTER 5u
#define IDSCP_EMU_BANK8_AXI 6u
#define IDSCP_EMU_BANK8_SYSTEM 7u /* firewall, watchdog, quiesce time-out */
/* Two banks (bring-up): the protected arrays, everything else. */
#define IDSCP_EMU_BANK2_ARRAYS 0u
#define IDSCP_EMU_BANK2_OTHER 1u

/* ------------------------------------------------------------------ status and control */
#define IDSCP_STATUS_TCM 0x000u
#define IDSCP_STATUS_TCM_INIT_DONE_MASK 0x1u
#define IDSCP_STATUS_IC_CTRL 0x010u
#define IDSCP_STATUS_IC_CTRL_ENABLE_MASK 0x1u
#define IDSCP_STATUS_IC_CTRL_INVALIDATE_MASK 0x2u
#define IDSCP_STATUS_IC_CTRL_CHECK_MASK 0x4u
#define IDSCP_STATUS_IC_CTRL_CHECK_BUSY_MASK 0x8u
#define IDSCP_STATUS_DC_CTRL 0x014u
#define IDSCP_STATUS_DC_CTRL_ENABLE_MASK 0x1u
#define IDSCP_STATUS_DC_CTRL_PREFETCH_MASK 0x2u
#define IDSCP_STATUS_DC_CTRL_INVALIDATE_MASK 0x4u /* discards dirty lines */
#define IDSCP_STATUS_DC_CTRL_CLEAN_ALL_MASK 0x8u    /* write-back D-cache configurations */
#define IDSCP_STATUS_DC_CTRL_FLUSH_ALL_MASK 0x10u   /* write-back D-cache configurations */
#define IDSCP_STATUS_DC_CTRL_BUSY_MASK 0x100u       /* clean-all or flush-all in progress */
#define IDSCP_STATUS_DC_SCRUB 0x018u                /* write-back D-cache configurations */
#define IDSCP_STATUS_DC_SCRUB_ENABLE_MASK 0x1u
#define IDSCP_STATUS_DC_SCRUB_INTERVAL_SHIFT 16
#define IDSCP_STATUS_DC_SCRUB_INTERVAL_MASK 0xFFFF0000u
#define IDSCP_STATUS_VOTER 0x020u

/* ------------------------------------------------------------------ heartbeat */
#define IDSCP_HEARTBEAT_SET 0x000u
#define IDSCP_HEARTBEAT_FLAGS 0x004u

/* ------------------------------------------------------------------ run controller */
#define IDSCP_RC_RUN 0x000u
#define IDSCP_RC_RESTART 0x004u
#define IDSCP_RC_ROLLBACK 0x008u /* W1S, bit h: roll hart h back (recovery unit only) */
#define IDSCP_RC_QUIESCE_TIMEOUT 0x00Cu
#define IDSCP_RC_QUIESCE_TIMEOUT_RESET 0x400u
#define IDSCP_RC_EVENT 0x010u
#define IDSCP_RC_EVENT_DONE_SHIFT 0   /* bit h: restart of hart h done */
#define IDSCP_RC_EVENT_TIMEOUT_SHIFT 8 /* bit 8 + h: quiesce time-out of hart h */
#define IDSCP_RC_RESTART_PC(h) (0x040u + 4u * (h))
#define IDSCP_RC_STATUS(h) (0x080u + 4u * (h))
#define IDSCP_RC_STATUS_RUNNING_MASK 0x01u
#define IDSCP_RC_STATUS_SLEEPING_MASK 0x02u
#define IDSCP_RC_STATUS_PARKED_MASK 0x04u
#define IDSCP_RC_STATUS_QUIESCED_MASK 0x08u
#define IDSCP_RC_STATUS_HALTED_MASK 0x10u
#define IDSCP_RC_STATUS_RESTARTING_MASK 0x20u

/* ------------------------------------------------------------------ recovery unit
 * Recovery window of the compute-core block (offsets 0x000 .. 0x7FF). */
#define IDSCP_RCV_ENABLE 0x000u       /* bit h: checkpointing of hart h (taken at its start) */
#define IDSCP_RCV_INTERVAL 0x004u     /* [6:0] records per interval, 0: none */
#define IDSCP_RCV_INTERVAL_MASK 0x7Fu
#define IDSCP_RCV_WDT_ENABLE 0x008u   /* bit h: watchdog stage-1 time-out rolls hart h back */
#define IDSCP_RCV_CKPT_PC(h) (0x100u + 0x10u * ((h) - 1u))
#define IDSCP_RCV_STATUS(h) (0x104u + 0x10u * ((h) - 1u))
#define IDSCP_RCV_STATUS_STATE_SHIFT 0
#define IDSCP_RCV_STATUS_STATE_MASK 0x3u /* 0 run, 1 commit, 2 rollback, 3 stopped */
#define IDSCP_RCV_STATUS_ACTIVE_MASK 0x4u
#define IDSCP_RCV_STATUS_TRIGGER_MASK 0x8u
#define IDSCP_RCV_STATUS_ROLLBACKS_SHIFT 8
#define IDSCP_RCV_STATUS_ROLLBACKS_MASK 0xFF00u
#define IDSCP_RCV_STATUS_LOG_USED_SHIFT 16
#define IDSCP_RCV_STATUS_LOG_USED_MASK 0xFF0000u
#define IDSCP_RCV_STATUS_HELD_SHIFT 24
#define IDSCP_RCV_STATUS_HELD_MASK 0x1F000000u

/* Redundant-thread mode (configurations with Cfg.rtm): pair p = harts 2p + 1 (leading) and
 * 2p + 2 (trailing). A write changing a pair's bit while a hart of the pair is not stopped is
 * refused with an error response. */
#define IDSCP_RTM_CTRL 0x00Cu         /* bit p: pair p in redundant-thread mode */
#define IDSCP_RTM_STATUS(p) (0x010u + 4u * (p))
#define IDSCP_RTM_STATUS_MISMATCHES_MASK 0xFFu
#define IDSCP_RTM_STATUS_KIND_SHIFT 8
#define IDSCP_RTM_STATUS_KIND_MASK 0x700u /* 1 store, 2 access, 3 interrupt, 4 order, 5 CSR */
#define IDSCP_RTM_STATUS_ON_MASK 0x800u
#define IDSCP_RTM_STATUS_LVQ_SHIFT 12
#define IDSCP_RTM_STATUS_LVQ_MASK 0x7F000u
#define IDSCP_RTM_STATUS_SCQ_SHIFT 19
#define IDSCP_RTM_STATUS_SCQ_MASK 0xF80000u
#define IDSCP_RTM_STATUS_LAG_SHIFT 24
#define IDSCP_RTM_STATUS_LAG_MASK 0xFF000000u

/* ------------------------------------------------------------------ watchdog (always-on) */
#define IDSCP_WDT_CTRL 0x000u
#define IDSCP_WDT_CTRL_ENABLE_MASK 0x1u
#define IDSCP_WDT_CTRL_LOCK_MASK 0x2u
#define IDSCP_WDT_KICK 0x004u
#define IDSCP_WDT_STAGE1 0x008u
#define IDSCP_WDT_STAGE1_RESET 0xFFFFu
#define IDSCP_WDT_STAGE2 0x00Cu
#define IDSCP_WDT_STAGE2_RESET 0xFFFFFu
#define IDSCP_WDT_MONITOR 0x010u
#define IDSCP_WDT_FLAGS 0x014u
#define IDSCP_WDT_STATUS 0x018u
#define IDSCP_WDT_STATUS_STAGE1_SHIFT 0 /* bit h: stage-1 time-out of hart h */
#define IDSCP_WDT_STATUS_STAGE2_MASK 0x80000000u
#define IDSCP_WDT_RESET_CAUSE 0x01Cu
#define IDSCP_WDT_RESET_CAUSE_MISSED_SHIFT 0 /* bit h: hart h missed its heartbeat at stage 2 */
#define IDSCP_WDT_RESET_CAUSE_COUNT_SHIFT 16 /* watchdog resets, saturating at 255 */
#define IDSCP_WDT_RESET_CAUSE_COUNT_MASK 0x00FF0000u
#define IDSCP_WDT_RESET_CAUSE_STAGE2_MASK 0x80000000u

/* ------------------------------------------------------------------ context transfer queue */
#define IDSCP_CTQ_CONFIG 0x000u
#define IDSCP_CTQ_CONFIG_MASK_SHIFT 0
#define IDSCP_CTQ_CONFIG_MASK_MASK 0xFFu
#define IDSCP_CTQ_CONFIG_COUNT_SHIFT 8
#define IDSCP_CTQ_CONFIG_COUNT_MASK 0xFFFF00u
#define IDSCP_CTQ_CONFIG_BROADCAST_MASK 0x80000000u
#define IDSCP_CTQ_PUSH 0x004u
#define IDSCP_CTQ_CMD 0x008u
#define IDSCP_CTQ_CMD_ABORT_MASK 0x1u
#define IDSCP_CTQ_CMD_ACK_MASK 0x2u
#define IDSCP_CTQ_CMD_CLR_OVERFLOW_MASK 0x4u
#define IDSCP_CTQ_STATUS 0x00Cu
#define IDSCP_CTQ_STATUS_LEVEL_SHIFT 0
#define IDSCP_CTQ_STATUS_LEVEL_MASK 0xFFu
#define IDSCP_CTQ_STATUS_BUSY_MASK 0x100u
#define IDSCP_CTQ_STATUS_DONE_MASK 0x200u
#define IDSCP_CTQ_STATUS_ABORTED_MASK 0x400u
#define IDSCP_CTQ_STATUS_OVERFLOW_MASK 0x800u /* sticky: a push found the queue full */
#define IDSCP_CTQ_STATUS_PUSH_LEFT_SHIFT 16
#define IDSCP_CTQ_STATUS_PUSH_LEFT_MASK 0xFFFF0000u

/* ------------------------------------------------------------------ TCM configuration */
#define IDSCP_TCMCFG_PRIV_BASE 0x000u
#define IDSCP_TCMCFG_PRIV_SIZE 0x004u
#define IDSCP_TCMCFG_LOCK 0x008u
#define IDSCP_TCMCFG_LOCK_LOCK_MASK 0x1u
#define IDSCP_TCMCFG_STARVE 0x00Cu
#define IDSCP_TCMCFG_STARVE_LIMIT_MASK 0xFFu
#define IDSCP_TCMCFG_SCRUB 0x010u
#define IDSCP_TCMCFG_SCRUB_ENABLE_MASK 0x1u
#define IDSCP_TCMCFG_SCRUB_INTERVAL_SHIFT 16
#define IDSCP_TCMCFG_SCRUB_INTERVAL_MASK 0xFFFF0000u
#define IDSCP_TCMCFG_SCRUB_COUNT 0x014u /* corrected words written back (RO) */
#define IDSCP_TCMCFG_SCRUB_POS 0x018u   /* next word the scrubber reads (RO) */
/* Row remap of TCM RAM k (0 ITCM, 1 DTCM bank 0, 2 DTCM bank 1), with the memory self-test: the
   row (ITCM row = byte address / 8, DTCM bank word = bank offset / 4) is served from a spare row;
   a write loads the spare row with zero (valid check bits). */
#define IDSCP_TCMCFG_REMAP(k) (0x020u + 4u * (k))
#define IDSCP_TCMCFG_REMAP_ENABLE_MASK 0x1u
#define IDSCP_TCMCFG_REMAP_ROW_SHIFT 16
#define IDSCP_TCMCFG_REMAP_ROW_MASK 0xFFFF0000u

/* ------------------------------------------------------------------ memory self-test */
#define IDSCP_MBIST_CTRL 0x000u
#define IDSCP_MBIST_CTRL_START_MASK 0x1u
#define IDSCP_MBIST_CTRL_ALL_MASK 0x2u
#define IDSCP_MBIST_CTRL_ALG_SHIFT 4 /* 0 March C-, 1 checkerboard, 2 both */
#define IDSCP_MBIST_CTRL_ALG_MASK 0x30u
#define IDSCP_MBIST_STATUS 0x004u
#define IDSCP_MBIST_STATUS_BUSY_MASK 0x1u
#define IDSCP_MBIST_STATUS_DONE_MASK 0x2u
#define IDSCP_MBIST_STATUS_FAIL_MASK 0x4u
#define IDSCP_MBIST_STATUS_REFUSED_MASK 0x8u
#define IDSCP_MBIST_STATUS_STRAP_MASK 0x10u
#define IDSCP_MBIST_SEL 0x008u
#define IDSCP_MBIST_RESULT(k) (0x010u + 8u * (k))
#define IDSCP_MBIST_RESULT_PRESENT_MASK 0x1u
#define IDSCP_MBIST_RESULT_TESTED_MASK 0x2u
#define IDSCP_MBIST_RESULT_FAIL_MASK 0x4u
#define IDSCP_MBIST_RESULT_ADDR_SHIFT 16
#define IDSCP_MBIST_FAIL_BIT(k) (0x014u + 8u * (k))
#define IDSCP_MBIST_FAIL_BIT_BIT_MASK 0x1FFu
#define IDSCP_MBIST_FAIL_BIT_ELEM_SHIFT 16
#define IDSCP_MBIST_FAIL_BIT_ELEM_MASK 0xF0000u
#define IDSCP_MBIST_FAIL_BIT_MORE_MASK 0x80000000u
#define IDSCP_MBIST_ARRAYS 30u

/* ------------------------------------------------------------------ segment table */
#define IDSCP_SEG_ENTRY(i) (0x000u + 4u * (i))
#define IDSCP_SEG_ENTRY_AXI_BASE_SHIFT 0 /* AXI address bits [39:28] */
#define IDSCP_SEG_ENTRY_AXI_BASE_MASK 0xFFFu
#define IDSCP_SEG_ENTRY_CACHEABLE_MASK (1u << 16)
#define IDSCP_SEG_ENTRY_DEVICE_MASK (1u << 17)
#define IDSCP_SEG_ENTRY_CMP_ENABLE_MASK (1u << 18)
#define IDSCP_SEG_ENTRY_EXCL_MASK (1u << 19) /* exclusive-capable (AXI exclusives) */
#define IDSCP_SEG_ENTRY_WB_MASK (1u << 20)   /* write-back, with cacheable (write-back D-cache) */
#define IDSCP_SEG_TIMEOUT 0x100u
#define IDSCP_SEG_TIMEOUT_MASK 0xFFFFFFu
#define IDSCP_SEG_XTAB 0x104u /* timed-out ID table of the AXI manager */
#define IDSCP_SEG_XTAB_RETIRE_MASK 0x1u /* write: retire every entry and held slot */
#define IDSCP_SEG_XTAB_COUNT_SHIFT 0    /* read: entries in use */
#define IDSCP_SEG_XTAB_COUNT_MASK 0x1Fu
#define IDSCP_SEG_XTAB_FULL_MASK (1u << 8)
#define IDSCP_SEG_XTAB_HELD_SHIFT 16 /* read: slots held with the table full */
#define IDSCP_SEG_XTAB_HELD_MASK 0x1F0000u

/* ------------------------------------------------------------------ error injection */
#define IDSCP_INJ_ENTRY(k) (0x000u + 4u * (k))
#define IDSCP_INJ_ENTRY_ARMED_MASK 0x1u
#define IDSCP_INJ_ENTRY_TWO_MASK 0x2u
#define IDSCP_INJ_ENTRY_BIT_A_SHIFT 2
#define IDSCP_INJ_ENTRY_BIT_A_MASK 0x1FCu
#define IDSCP_INJ_ENTRY_BIT_B_SHIFT 9
#define IDSCP_INJ_ENTRY_BIT_B_MASK 0xFE00u
/* Protected arrays k (idscp_pkg::Inj*). */
#define IDSCP_INJ_ITCM 0u
#define IDSCP_INJ_DTCM0 1u
#define IDSCP_INJ_DTCM1 2u
#define IDSCP_INJ_IC_DATA 3u
#define IDSCP_INJ_IC_TAG 4u
#define IDSCP_INJ_DC_DATA 5u
#define IDSCP_INJ_DC_TAG 6u
#define IDSCP_INJ_CMP_RF(h) (7u + (h) - 1u) /* register file of compute hart h = 1..N */
/* With the recovery unit (Cfg.recovery), n = N compute harts of the configuration: */
#define IDSCP_INJ_RCV_LOG(n, h) (7u + (n) + (h) - 1u)       /* recovery log of compute hart h */
#define IDSCP_INJ_RCV_CKPT(n, h) (7u + 2u * (n) + (h) - 1u) /* its checkpoint file */
#define IDSCP_INJ_RCV_CSR(n, h) (7u + 3u * (n) + (h) - 1u)  /* its checkpoint CSR words */
/* Number of injection registers K; offsets 4 * K and above answer with error. */
#define IDSCP_INJ_COUNT(n, rcv) (7u + (n) + ((rcv) ? 3u * (n) : 0u))
/* SECDED codewords of the TCMs: (39,32), data bits 0..31 then check bits 32..38. */
#define IDSCP_SECDED_DATA_BITS 32u
#define IDSCP_SECDED_CHECK_BITS 7u

/* ------------------------------------------------------------------ AXI subordinate block */
#define IDSCP_AXIS_BOOT_CTRL 0x000u
#define IDSCP_AXIS_BOOT_CTRL_RELEASE_MASK 0x1u
#define IDSCP_AXIS_BOOT_CTRL_HOLD_MASK 0x2u

/* ------------------------------------------------------------------ hart fast page */
#define IDSCP_FP_CTQ_POP 0x000u
#define IDSCP_FP_CTQ_STATUS 0x004u
#define IDSCP_FP_HEARTBEAT 0x008u
/* Fast-page offsets as 12-bit signed immediates from x0 (the page is the top 2 KB). */
#define IDSCP_FP_X0_CTQ_POP (-2048)
#define IDSCP_FP_X0_CTQ_STATUS (-2044)
#define IDSCP_FP_X0_HEARTBEAT (-2040)

/* ------------------------------------------------------------------ CSRs */
#define IDSCP_CSR_MVOTERR 0xFC0
/* mip/mie bits. */
#define IDSCP_MIP_MSIP_BIT 3
#define IDSCP_MIP_MTIP_BIT 7
#define IDSCP_MIP_MEIP_BIT 11
#define IDSCP_MIP_LOCAL_BASE 16
/* Local interrupts of the control core: mip bit 16 + index. */
#define IDSCP_CC_LOCAL_EMU 0
#define IDSCP_CC_LOCAL_CTQ_DONE 1
#define IDSCP_CC_LOCAL_BUS_ERR 2
#define IDSCP_CC_LOCAL_RUNCTL 3
#define IDSCP_CC_LOCAL_WDT(h) (3 + (h)) /* watchdog time-out of hart h = 1..7 */
/* Local interrupts of a compute hart. */
#define IDSCP_CMP_LOCAL_CTQ 0
#define IDSCP_CMP_LOCAL_BUS_ERR 1
#define IDSCP_MIP_LOCAL(i) (1u << (IDSCP_MIP_LOCAL_BASE + (i)))
/* mcause of an interrupt: bit 31 and the interrupt number. */
#define IDSCP_MCAUSE_INTERRUPT_MASK 0x80000000u
#define IDSCP_MCAUSE_CODE_MASK 0x1Fu
#define IDSCP_CAUSE_LOAD_ACCESS 5u
#define IDSCP_CAUSE_STORE_ACCESS 7u
#define IDSCP_MSTATUS_MIE_MASK 0x8u

#endif
