// idscp_regmap_pkg: register map of the complex.
// Block bases inside the shared and private register segments, and the byte offset of every
// register inside its block. Fields and access rules are in the register chapter of doc/.
package idscp_regmap_pkg;

  import idscp_pkg::*;

  // ------------------------------- shared segment (all masters) --------------------------------
  localparam addr_t IntcBase = SharedRegBase + 32'h0000;
  localparam addr_t TimerBase = SharedRegBase + 32'h1000;
  localparam addr_t EmuBase = SharedRegBase + 32'h2000;
  localparam addr_t StatusBase = SharedRegBase + 32'h3000;
  localparam addr_t HeartbeatBase = SharedRegBase + 32'h4000;

  // Interrupt controller.
  localparam logic [11:0] INTC_PRIO = 12'h000;  // + 4 * source: priority, 0 = off
  localparam logic [11:0] INTC_PENDING = 12'h100;  // + 4 * word: pending bits (RO)
  localparam logic [11:0] INTC_EDGE = 12'h180;  // + 4 * word: 1 = edge-triggered source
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

  // Cache and TCM status and control.
  localparam logic [11:0] STATUS_TCM = 12'h000;  // init done, scrubber position
  localparam logic [11:0] STATUS_IC_CTRL = 12'h010;  // enable, invalidate-all command
  localparam logic [11:0] STATUS_DC_CTRL = 12'h014;  // enable, invalidate-all, prefetch enable
  localparam logic [11:0] STATUS_VOTER = 12'h020;  // control-core disagreement count (RO)

  // Heartbeat: a compute hart's write sets its own flag; reads return all flags.
  localparam logic [11:0] HEARTBEAT_SET = 12'h000;
  localparam logic [11:0] HEARTBEAT_FLAGS = 12'h004;

  // ------------------------------- private segment (control core only) -------------------------
  localparam addr_t RunctlBase = PrivRegBase + 32'h0000;
  localparam addr_t WdtBase = PrivRegBase + 32'h1000;
  localparam addr_t CtqBase = PrivRegBase + 32'h2000;
  localparam addr_t TcmCfgBase = PrivRegBase + 32'h3000;
  localparam addr_t SegmentBase = PrivRegBase + 32'h4000;
  localparam addr_t InjectBase = PrivRegBase + 32'h5000;

  // Run controller.
  localparam logic [11:0] RC_RUN = 12'h000;  // bit h: hart h fetch enable
  localparam logic [11:0] RC_RESTART = 12'h004;  // write bit h: restart hart h (W1S)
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

  // Context transfer queue.
  localparam logic [11:0] CTQ_CONFIG = 12'h000;  // hart mask, word count, broadcast
  localparam logic [11:0] CTQ_PUSH = 12'h004;  // write: push a data word
  localparam logic [11:0] CTQ_CMD = 12'h008;  // bit 0: abort
  localparam logic [11:0] CTQ_STATUS = 12'h00C;  // level, busy, done

  // TCM configuration: firewall, arbitration, scrubber.
  localparam logic [11:0] TCMCFG_PRIV_BASE = 12'h000;  // private DTCM window base (byte offset)
  localparam logic [11:0] TCMCFG_PRIV_SIZE = 12'h004;  // private DTCM window size in bytes
  localparam logic [11:0] TCMCFG_LOCK = 12'h008;  // bit 0: window locked until reset
  localparam logic [11:0] TCMCFG_STARVE = 12'h00C;  // anti-starvation limit in cycles
  localparam logic [11:0] TCMCFG_SCRUB = 12'h010;  // enable, interval

  // Segment table: + 4 * segment.
  localparam logic [11:0] SEG_ENTRY = 12'h000;
  localparam int unsigned SEG_AXI_BASE_LO = 0;  // bits [11:0]: AXI address bits [39:28]
  localparam int unsigned SEG_AXI_BASE_HI = 11;
  localparam int unsigned SEG_CACHEABLE = 16;
  localparam int unsigned SEG_DEVICE = 17;
  localparam int unsigned SEG_CMP_ENABLE = 18;  // compute harts may access the segment
  localparam logic [11:0] SEG_TIMEOUT = 12'h100;  // AXI response timeout [23:0], 0 = off

  // Error injection: + 4 * protected array.
  localparam logic [11:0] INJ_ENTRY = 12'h000;
  localparam int unsigned InjItcm = 0;
  localparam int unsigned InjDtcm = 1;
  localparam int unsigned InjIcData = 2;
  localparam int unsigned InjIcTag = 3;
  localparam int unsigned InjDcData = 4;
  localparam int unsigned InjDcTag = 5;
  localparam int unsigned InjCmpRf = 6;
  localparam int unsigned NumInjArrays = 7;

  // ------------------------------- AXI subordinate block ---------------------------------------
  localparam logic [11:0] AXIS_BOOT_CTRL = 12'h000;  // bit 0: release the control core
  localparam int unsigned AXIS_BOOT_RELEASE = 0;
  localparam int unsigned AXIS_BOOT_HOLD = 1;

  // ------------------------------- hart fast page ----------------------------------------------
  localparam logic [10:0] FP_CTQ_POP = 11'h000;  // read: pop one context word
  localparam logic [10:0] FP_CTQ_STATUS = 11'h004;  // words available to this hart
  localparam logic [10:0] FP_HEARTBEAT = 11'h008;  // write: set own heartbeat flag

endpackage
