// idscp_regmap_pkg: register map of the complex.
// Block bases inside the shared and private register segments, and the byte offset of every
// register inside its block. Fields and access rules are in the register chapter of doc/.
package idscp_regmap_pkg;

  import idscp_pkg::*;

  // ------------------------------- register blocks ---------------------------------------------
  // Every register block of the two segments, as the register-bus fabric indexes its block ports.
  typedef enum int unsigned {
    BLK_INTC      = 0,
    BLK_TIMER     = 1,
    BLK_EMU       = 2,
    BLK_STATUS    = 3,
    BLK_HEARTBEAT = 4,
    BLK_RUNCTL    = 5,
    BLK_WDT       = 6,
    BLK_CTQ       = 7,
    BLK_TCMCFG    = 8,
    BLK_SEGMENT   = 9,
    BLK_INJECT    = 10,
    BLK_CMPREG    = 11,
    BLK_MBIST     = 12
  } rb_block_e;

  localparam int unsigned NumRbBlocks = 13;

  // Base address of each block, indexed by rb_block_e.
  function automatic addr_t rb_block_base(rb_block_e blk);
    unique case (blk)
      BLK_INTC:      return SharedRegBase + 32'h0000;
      BLK_TIMER:     return SharedRegBase + 32'h1000;
      BLK_EMU:       return SharedRegBase + 32'h2000;
      BLK_STATUS:    return SharedRegBase + 32'h3000;
      BLK_HEARTBEAT: return SharedRegBase + 32'h4000;
      BLK_RUNCTL:    return PrivRegBase + 32'h0000;
      BLK_WDT:       return PrivRegBase + 32'h1000;
      BLK_CTQ:       return PrivRegBase + 32'h2000;
      BLK_TCMCFG:    return PrivRegBase + 32'h3000;
      BLK_SEGMENT:   return PrivRegBase + 32'h4000;
      BLK_INJECT:    return PrivRegBase + 32'h5000;
      BLK_CMPREG:    return PrivRegBase + 32'h6000;
      BLK_MBIST:     return PrivRegBase + 32'h8000;
      default:       return '0;
    endcase
  endfunction

  // Blocks of the private segment (reached only by the control core's data port, read-only by
  // the AXI subordinate and the debug system bus).
  function automatic bit rb_block_private(rb_block_e blk);
    return blk >= BLK_RUNCTL;
  endfunction

  // A block of an optional feature exists only in configurations with that feature: the
  // compute-core block holds the recovery units' and the performance monitors' registers, the
  // memory self-test block the self-test results. The fabric decodes an absent block's range
  // as a hole (PrivRegBase + 0x7000 is always one).
  function automatic bit rb_block_present(idscp_cfg_pkg::cfg_t cfg, rb_block_e blk);
    unique case (blk)
      BLK_CMPREG: return cfg.recovery || cfg.zihpm;
      BLK_MBIST:  return cfg.mbist;
      default:    return 1'b1;
    endcase
  endfunction

  // ------------------------------- shared segment (all masters) --------------------------------
  localparam addr_t IntcBase = rb_block_base(BLK_INTC);
  localparam addr_t TimerBase = rb_block_base(BLK_TIMER);
  localparam addr_t EmuBase = rb_block_base(BLK_EMU);
  localparam addr_t StatusBase = rb_block_base(BLK_STATUS);
  localparam addr_t HeartbeatBase = rb_block_base(BLK_HEARTBEAT);

  // Interrupt controller.
  localparam logic [11:0] INTC_PRIO = 12'h000;  // + 4 * source: priority, 0 = off
  localparam logic [11:0] INTC_PENDING = 12'h100;  // + 4 * word: pending bits (RO)
  localparam logic [11:0] INTC_EDGE = 12'h180;  // + 4 * word: 1 = edge-triggered source
  localparam logic [11:0] INTC_BUSERR = 12'h1C0;  // bit h: store bus error of hart h (W1C)
  localparam logic [11:0] INTC_TARGET = 12'h200;  // + 0x20 * hart: per-target block
  localparam logic [11:0] INTC_T_ENABLE_LO = 12'h00;  // sources 0..31
  localparam logic [11:0] INTC_T_ENABLE_HI = 12'h04;  // sources 32..63
  localparam logic [11:0] INTC_T_THRESHOLD = 12'h08;  // only priorities above are delivered
  localparam logic [11:0] INTC_T_CLAIM = 12'h0C;  // read: claim, write: complete
  localparam int unsigned IntcTargetStride = 32'h20;

  // Timer.
  localparam logic [11:0] TIMER_MTIME_LO = 12'h000;
  localparam logic [11:0] TIMER_MTIME_HI = 12'h004;
  localparam logic [11:0] TIMER_MTIMECMP = 12'h100;  // + 8 * hart: low word, +4 high word
  localparam logic [11:0] TIMER_MSIP = 12'h200;  // + 4 * hart: bit 0

  // Error management unit.
  localparam logic [11:0] EMU_BANK = 12'h000;  // + 0x40 * bank: record bank
  localparam logic [11:0] EMU_B_STATUS = 12'h00;  // valid, severity, source, hart, overflow
  localparam logic [11:0] EMU_B_ADDR = 12'h04;
  localparam logic [11:0] EMU_B_SYNDROME = 12'h08;
  localparam logic [11:0] EMU_B_CE_COUNT = 12'h0C;  // corrected-event counter
  localparam logic [11:0] EMU_B_CE_THRESH = 12'h10;  // counter threshold for the interrupt
  localparam logic [11:0] EMU_B_CTRL = 12'h14;  // output and interrupt enables
  localparam int unsigned EmuBankStride = 32'h40;
  localparam logic [11:0] EMU_SUMMARY = 12'h800;  // valid and threshold bits of all banks
  localparam logic [11:0] EMU_STALE_CLEARS = 12'h804;  // ignored stale B_STATUS clears (RO)
  // B_STATUS[23:16]: record sequence number, bumped on every change of the record; a B_STATUS
  // write clears valid or overflow only when its bits [23:16] equal the current number.
  localparam int unsigned EMU_SEQ_LO = 16;
  localparam int unsigned EMU_SEQ_W = 8;

  // Cache and TCM status and control.
  localparam logic [11:0] STATUS_TCM = 12'h000;  // init done, scrubber position
  localparam logic [11:0] STATUS_IC_CTRL = 12'h010;  // enable, invalidate-all command
  localparam logic [11:0] STATUS_DC_CTRL = 12'h014;  // enable, invalidate-all, prefetch enable
  localparam logic [11:0] STATUS_DC_SCRUB = 12'h018;  // D-cache scrubber (Cfg.wb_dcache)
  localparam logic [11:0] STATUS_VOTER = 12'h020;  // control-core disagreement count (RO)

  // Heartbeat: a compute hart's write sets its own flag; reads return all flags.
  localparam logic [11:0] HEARTBEAT_SET = 12'h000;
  localparam logic [11:0] HEARTBEAT_FLAGS = 12'h004;

  // ------------------------------- private segment (control core only) -------------------------
  localparam addr_t RunctlBase = rb_block_base(BLK_RUNCTL);
  localparam addr_t WdtBase = rb_block_base(BLK_WDT);
  localparam addr_t CtqBase = rb_block_base(BLK_CTQ);
  localparam addr_t TcmCfgBase = rb_block_base(BLK_TCMCFG);
  localparam addr_t SegmentBase = rb_block_base(BLK_SEGMENT);
  localparam addr_t InjectBase = rb_block_base(BLK_INJECT);

  // Run controller.
  localparam logic [11:0] RC_RUN = 12'h000;  // bit h: hart h fetch enable
  localparam logic [11:0] RC_RESTART = 12'h004;  // write bit h: restart hart h (W1S)
  localparam logic [11:0] RC_ROLLBACK = 12'h008;  // write bit h: roll hart h back (Cfg.recovery)
  localparam logic [11:0] RC_QUIESCE_TIMEOUT = 12'h00C;
  localparam logic [11:0] RC_EVENT = 12'h010;  // restart done, timeout (W1C)
  localparam logic [11:0] RC_RESTART_PC = 12'h040;  // + 4 * hart
  localparam logic [11:0] RC_STATUS = 12'h080;  // + 4 * hart: status and restarting

  // Watchdog (its registers live in the always-on domain, reached through a handshake).
  localparam logic [11:0] WDT_CTRL = 12'h000;  // enable, lock
  localparam logic [11:0] WDT_KICK = 12'h004;  // write any value: kick
  localparam logic [11:0] WDT_STAGE1 = 12'h008;  // stage-1 limit in clk_aon cycles
  localparam logic [11:0] WDT_STAGE2 = 12'h00C;  // stage-2 limit in clk_aon cycles
  localparam logic [11:0] WDT_MONITOR = 12'h010;  // bit h: hart h is monitored
  localparam logic [11:0] WDT_FLAGS = 12'h014;  // heartbeat flags (RO)
  localparam logic [11:0] WDT_STATUS = 12'h018;  // per-hart timeout (W1C), stage 2
  localparam logic [11:0] WDT_RESET_CAUSE = 12'h01C;  // stage-2 reset, missed harts, count (W1C)

  // Context transfer queue.
  localparam logic [11:0] CTQ_CONFIG = 12'h000;  // hart mask, word count, broadcast
  localparam logic [11:0] CTQ_PUSH = 12'h004;  // write: push a data word
  localparam logic [11:0] CTQ_CMD = 12'h008;  // bit 0: abort, bit 2: clear overflow
  localparam logic [11:0] CTQ_STATUS = 12'h00C;  // level, busy, done, overflow

  // TCM configuration: firewall, arbitration, scrubber.
  localparam logic [11:0] TCMCFG_PRIV_BASE = 12'h000;  // private DTCM window base (byte offset)
  localparam logic [11:0] TCMCFG_PRIV_SIZE = 12'h004;  // private DTCM window size in bytes
  localparam logic [11:0] TCMCFG_LOCK = 12'h008;  // bit 0: window locked until reset
  localparam logic [11:0] TCMCFG_STARVE = 12'h00C;  // anti-starvation limit in cycles
  localparam logic [11:0] TCMCFG_SCRUB = 12'h010;  // enable, interval
  localparam logic [11:0] TCMCFG_SCRUB_COUNT = 12'h014;  // corrected words written back (RO)
  localparam logic [11:0] TCMCFG_SCRUB_POS = 12'h018;  // next word the scrubber reads (RO)
  // + 4 * RAM (0 ITCM, 1 DTCM bank 0, 2 DTCM bank 1): row remap, Cfg.mbist only
  localparam logic [11:0] TCMCFG_REMAP = 12'h020;

  // Segment table: + 4 * segment.
  localparam logic [11:0] SEG_ENTRY = 12'h000;
  localparam int unsigned SEG_AXI_BASE_LO = 0;  // bits [11:0]: AXI address bits [39:28]
  localparam int unsigned SEG_AXI_BASE_HI = 11;
  localparam int unsigned SEG_CACHEABLE = 16;
  localparam int unsigned SEG_DEVICE = 17;
  localparam int unsigned SEG_CMP_ENABLE = 18;  // compute harts may access the segment
  localparam int unsigned SEG_EXCL = 19;  // exclusive-capable (configurations with AXI exclusives)
  localparam int unsigned SEG_WB = 20;  // with SEG_CACHEABLE: write-back (Cfg.wb_dcache)
  localparam logic [11:0] SEG_TIMEOUT = 12'h100;  // AXI response timeout [23:0], 0 = off
  // Timed-out ID table of the AXI manager: read occupancy and full flag, write bit 0 to retire
  // every entry (after the SoC has reset the path to the silent subordinates).
  localparam logic [11:0] SEG_XTAB = 12'h104;

  // Error injection: + 4 * protected array (idscp_pkg::InjItcm .. InjCmpRfBase + hart - 1, then
  // with the recovery unit inj_rcv_log_base() and inj_rcv_ckpt_base() + hart - 1).
  // Compute-core block (present with Cfg.recovery or Cfg.zihpm): the recovery registers below
  // CMPREG_HPM, then one performance-monitor window per compute hart h (1..7) at
  // CMPREG_HPM + CmpregHpmStride * (h - 1). A window of an absent feature answers with error.
  localparam addr_t CmpregBase = rb_block_base(BLK_CMPREG);
  // Memory self-test results (Cfg.mbist), read only; offsets as the APB debug window's
  // (idscp_dm_pkg::DM_MBIST_BASE + offset).
  localparam addr_t MbistBase = rb_block_base(BLK_MBIST);
  localparam logic [11:0] MBIST_CTRL = 12'h000;
  localparam logic [11:0] MBIST_STATUS = 12'h004;
  localparam logic [11:0] MBIST_SEL = 12'h008;
  localparam logic [11:0] MBIST_RESULT = 12'h010;  // + 8 * array
  localparam logic [11:0] MBIST_FAIL_BIT = 12'h014;  // + 8 * array
  localparam int unsigned MbistArrayStride = 8;
  localparam logic [11:0] CMPREG_RCV = 12'h000;
  localparam logic [11:0] CMPREG_HPM = 12'h800;
  localparam int unsigned CmpregHpmStride = 32'h100;

  localparam logic [11:0] INJ_ENTRY = 12'h000;
  localparam int unsigned INJ_ARMED = 0;  // set: armed; cleared by hardware after the write
  localparam int unsigned INJ_TWO = 1;  // flip the second bit as well
  localparam int unsigned INJ_BIT_A_LO = 2;  // [8:2] first codeword bit
  localparam int unsigned INJ_BIT_B_LO = 9;  // [15:9] second codeword bit

  // ------------------------------- AXI subordinate block ---------------------------------------
  localparam logic [11:0] AXIS_BOOT_CTRL = 12'h000;  // bit 0: release the control core
  localparam int unsigned AXIS_BOOT_RELEASE = 0;
  localparam int unsigned AXIS_BOOT_HOLD = 1;

  // ------------------------------- hart fast page ----------------------------------------------
  localparam logic [10:0] FP_CTQ_POP = 11'h000;  // read: pop one context word
  localparam logic [10:0] FP_CTQ_STATUS = 11'h004;  // words available to this hart
  localparam logic [10:0] FP_HEARTBEAT = 11'h008;  // write: set own heartbeat flag

endpackage
