// idscp_top_rb_unlisted_test: offsets that no register occupies, in every register block of the
// configuration, read through the AXI subordinate, and the debug port's windows read through the
// APB port. Expected values come from the register chapter (doc/registers.rst) and the unit
// chapters: the register bus answers an unassigned offset with error = 1, rdata = 0 (register
// bus chapter), which the subordinate returns as SLVERR with the data returned (AXI chapter,
// AXI subordinate: behaviour); a region outside the register segments, the TCMs and the
// subordinate's own block answers DECERR with RDATA 0; the debug port answers an address that
// names no register with PSLVERR and PRDATA 0 (debug module chapter, APB port; memory self-test
// chapter, Registers).
// Flow: reset with the boot hold set, the images loaded; before the release the documented
// reset values of a few registers of every block (OKAY with that value), the APB checks and a
// first sweep of the unlisted offsets; then the release, a program run (cc_boot_ext hands
// crc_ext, from cacheable external memory, to hart 1; the TCM programs do not fit bring-up's
// 4 KB ITCM) and its verdicts; then the firmware's values (segment table, run
// controller, BOOT_CTRL) and values written here through the subordinate (interrupt controller)
// read back, and the whole sweep and the APB checks again.
// The unlisted offsets of a block: the word after each listed register (the first of each gap
// and the words past the last register), the offsets 0x100..0xFFC whose low byte is that of a
// listed register (0x104, 0x204, ..., 0xF04 for a register at 0x004: a decoder that ignores
// upper offset bits answers them from that register), offsets the chapters name as unassigned
// (slots of absent harts, banks, windows and features) and the last word 0xFFC.
// Each check is named per block and kind (check <block>_unlisted, <block>_listed, ...); each
// failing offset is reported with its response and data, and a summary per block lists them.
// Catches: a decoder that ignores offset bits, a block that answers an unassigned offset with
// OKAY or with a register's data, an absent feature's window that answers, a block that errors
// every offset (the listed values).
// Not checked: writes to unlisted offsets, byte and halfword reads through the subordinate,
// registers whose value the bench cannot know (counters, MTIME_LO, T_CLAIM, whose read claims).
class idscp_top_rb_unlisted_test extends idscp_top_sys_test;

  typedef enum int unsigned {
    BlkIntc,
    BlkTimer,
    BlkEmu,
    BlkStatus,
    BlkHeartbeat,
    BlkRunctl,
    BlkWdt,
    BlkCtq,
    BlkTcmCfg,
    BlkSegTab,
    BlkInject,
    BlkCmpCore,
    BlkMbist,
    BlkAxis,
    NumBlks
  } blk_e;

  typedef int unsigned off_q_t[$];

  localparam int unsigned BlockBytes = 32'h1000;
  localparam int unsigned PageBytes = 32'h100;
  // Debug module (debug module chapter, Register map).
  localparam logic [11:0] DmId = 12'h000;
  localparam logic [11:0] DmHarts = 12'h004;
  localparam logic [11:0] DmHalted = 12'h008;
  localparam logic [11:0] DmSbCtrl = 12'h040;
  localparam logic [11:0] DmHartBase = 12'h100;
  localparam int unsigned DmHartBytes = 32'h40;
  localparam word_t DmIdValue = 32'h1D5C_D000;
  localparam word_t DmSbCtrlReset = 32'h2;
  localparam logic [11:0] TraceLo = 12'h080;
  localparam logic [11:0] TraceHi = 12'h0FC;
  localparam logic [11:0] TraceHoleLo = 12'h0B4;
  localparam logic [11:0] MbistWin = 12'h400;
  // Memory self-test (memory self-test chapter): 30 array indices.
  localparam int unsigned MbistArrays = 30;
  localparam word_t MbistStatusReset = word_t'(MbistArrays) << 16;
  // Firmware cc_boot (dv/tests/cases/cc_boot.c): SEG[8] cacheable, SEG[9] device, both open to
  // the compute harts (segment-table fields of the register chapter).
  localparam word_t Seg8Boot = 32'h0005_0008;
  localparam word_t Seg9Boot = 32'h0006_0009;
  localparam int unsigned OffsetsPerLine = 16;

  int unsigned checks[string];
  // Failing reads per block and unlisted offset, and per block and answer (response and data),
  // for the summary.
  int unsigned failed[string][int unsigned];
  int unsigned failed_answer[string][string];

  function new(string name, idscp_top_env env);
    super.new(name, env);
  endfunction

  virtual function void configure();
    cc_prog = "cc_boot_ext";
    cmp_prog = "crc_ext";
    cmp_entry = CmpEntryExt;
    hart_mask = 32'h2;
    max_cycles = 1500000;
  endfunction

  // A check of category cat; its error line names it as "check <cat>:".
  function bit chk(string cat, bit cond, string msg);
    if (!checks.exists(cat)) checks[cat] = 0;
    checks[cat]++;
    return idscp_report::check(cond, name, {"check ", cat, ": ", msg});
  endfunction

  // ------------------------------------------------------------------ register map (chapters)
  function word_t blk_base(blk_e b);
    case (b)
      BlkIntc: return 32'h0020_0000;
      BlkTimer: return 32'h0020_1000;
      BlkEmu: return 32'h0020_2000;
      BlkStatus: return 32'h0020_3000;
      BlkHeartbeat: return 32'h0020_4000;
      BlkRunctl: return 32'h0021_0000;
      BlkWdt: return 32'h0021_1000;
      BlkCtq: return 32'h0021_2000;
      BlkTcmCfg: return 32'h0021_3000;
      BlkSegTab: return 32'h0021_4000;
      BlkInject: return 32'h0021_5000;
      BlkCmpCore: return 32'h0021_6000;
      BlkMbist: return 32'h0021_8000;
      default: return 32'h0022_0000;
    endcase
  endfunction

  function string blk_name(blk_e b);
    case (b)
      BlkIntc: return "intc";
      BlkTimer: return "timer";
      BlkEmu: return "emu";
      BlkStatus: return "status";
      BlkHeartbeat: return "heartbeat";
      BlkRunctl: return "runctl";
      BlkWdt: return "wdt";
      BlkCtq: return "ctq";
      BlkTcmCfg: return "tcmcfg";
      BlkSegTab: return "segtab";
      BlkInject: return "inject";
      BlkCmpCore: return "cmpcore";
      BlkMbist: return "mbist";
      default: return "axis";
    endcase
  endfunction

  // The compute-core block exists with the recovery unit or the performance monitors, the
  // memory self-test block with Cfg.mbist; without them their ranges are holes.
  function bit blk_present(blk_e b);
    case (b)
      BlkCmpCore: return env.cfg.recovery || env.cfg.zihpm;
      BlkMbist: return env.cfg.mbist;
      default: return 1'b1;
    endcase
  endfunction

  function bit cmp_core_listed(int unsigned o);
    int unsigned n = env.cfg.num_cmp_harts;
    int unsigned h;
    int unsigned r;
    if (o < 32'h800) begin
      // Recovery window: the registers, the redundant-thread registers (Cfg.rtm) and two
      // registers per hart slot of 0x10 bytes.
      if (!env.cfg.recovery) return 1'b0;
      if (o <= 32'h008) return 1'b1;
      if (env.cfg.rtm && (o == 32'h00C || (o >= 32'h010 && o < 32'h010 + 4 * (n / 2)))) return 1'b1;
      if (o >= 32'h100 && o < 32'h100 + 32'h10 * n) return (o % 32'h10) < 32'h8;
      return 1'b0;
    end
    // Performance-monitor window of hart h at 0x800 + 0x100 (h - 1).
    if (!env.cfg.zihpm) return 1'b0;
    h = (o - 32'h800) / PageBytes + 1;
    r = o % PageBytes;
    return h <= n && (r <= 32'h14 || (r >= 32'h20 && r < 32'hA0));
  endfunction

  // Word offsets that the chapters list for block b in this configuration and that the AXI
  // subordinate may read.
  // Error-injection registers K (EMU chapter, Registers (error injection block)): the seven
  // fixed arrays, a register file per compute hart and, with the recovery unit, a log, a
  // checkpoint file and the checkpoint CSR words per compute hart.
  function int unsigned inj_count();
    int unsigned n = env.cfg.num_cmp_harts;
    return 7 + n + (env.cfg.recovery ? 3 * n : 0);
  endfunction

  function bit listed(blk_e b, int unsigned o);
    int unsigned n = env.cfg.num_cmp_harts;
    case (b)
      BlkIntc: begin
        if (o < 32'h100 || o inside {32'h100, 32'h104, 32'h180, 32'h184, 32'h1C0}) return 1'b1;
        if (o >= 32'h200 && o < 32'h300)
          return (o - 32'h200) / 32'h20 <= n && (o % 32'h20) < 32'h10;
        return 1'b0;
      end
      BlkTimer:
      return o inside {32'h000, 32'h004} || (o >= 32'h100 && o < 32'h100 + 8 * (n + 1)) ||
          (o >= 32'h200 && o < 32'h200 + 4 * (n + 1));
      BlkEmu:
      return (o < 32'h40 * env.cfg.emu_banks && (o % 32'h40) < 32'h18) ||
          o inside {32'h800, 32'h804};
      BlkStatus:
      return o inside {32'h000, 32'h010, 32'h014, 32'h020} || (o == 32'h018 && env.cfg.wb_dcache);
      BlkHeartbeat: return o inside {32'h000, 32'h004};
      BlkRunctl:
      return o inside {32'h000, 32'h004, 32'h00C, 32'h010} || (o == 32'h008 && env.cfg.recovery) ||
          (o >= 32'h044 && o <= 32'h040 + 4 * n) || (o >= 32'h084 && o <= 32'h080 + 4 * n);
      BlkWdt: return o <= 32'h01C;
      BlkCtq: return o <= 32'h00C;
      BlkTcmCfg: return o <= 32'h018 || (env.cfg.mbist && o >= 32'h020 && o <= 32'h028);
      BlkSegTab: return o < 32'h040 || o inside {32'h100, 32'h104};
      BlkInject: return o < 4 * inj_count();
      BlkCmpCore: return cmp_core_listed(o);
      BlkMbist: return o inside {32'h000, 32'h004, 32'h008} || (o >= 32'h010 && o < 32'h100);
      default: return o == 32'h000;
    endcase
  endfunction

  // Offsets that the chapters name as unassigned (slots of absent harts, banks and targets,
  // windows and fields of absent features, their examples); those listed in this
  // configuration are dropped by the caller.
  function off_q_t named_holes(blk_e b);
    int unsigned n = env.cfg.num_cmp_harts;
    off_q_t q;
    case (b)
      BlkIntc: q = {32'h108, 32'h1C4, 32'h210, 32'h200 + 32'h20 * (n + 1), 32'h2FC, 32'h300};
      BlkTimer: q = {32'h008, 32'h0FC, 32'h100 + 8 * (n + 1), 32'h200 + 4 * (n + 1)};
      BlkEmu:
      q = {32'h018, 32'h03C, 32'h40 * env.cfg.emu_banks, 32'h7FC, 32'h808, 32'h80C, 32'hFFC};
      BlkStatus: q = {32'h004, 32'h008, 32'h00C, 32'h018, 32'h01C, 32'h024};
      BlkHeartbeat: q = {32'h008, 32'h00C};
      BlkRunctl:
      q = {
        32'h008,
        32'h014,
        32'h03C,
        32'h040,
        32'h080,
        32'h040 + 4 * (n + 1),
        32'h080 + 4 * (n + 1),
        32'h0FC
      };
      BlkWdt: q = {32'h020, 32'h024, 32'h0FC};
      BlkCtq: q = {32'h010, 32'h014, 32'h0FC};
      BlkTcmCfg: q = {32'h01C, 32'h020, 32'h024, 32'h028, 32'h02C, 32'h0FC};
      BlkSegTab: q = {32'h040, 32'h0FC, 32'h108, 32'h1FC};
      BlkInject: q = {4 * inj_count(), 32'h0FC};
      BlkCmpCore:
      q = {
        32'h00C,
        32'h010,
        32'h01C,
        32'h020,
        32'h0FC,
        32'h108,
        32'h10C,
        32'h100 + 32'h10 * n,
        32'h7FC,
        32'h818,
        32'h81C,
        32'h8A0,
        32'h8FC,
        32'h800 + PageBytes * n
      };
      BlkMbist: q = {32'h00C, 32'h100, 32'h104, 32'h108, 32'h110, 32'h1FC, 32'h800};
      default: q = {32'h004, 32'h008, 32'h100, 32'h104, 32'h800};
    endcase
    return q;
  endfunction

  // The unlisted word offsets read in block b, ascending.
  function off_q_t unlisted_offsets(blk_e b);
    bit cand[int unsigned];
    bit low[int unsigned];
    int unsigned last = 0;
    off_q_t named = named_holes(b);
    off_q_t q;
    for (int unsigned o = 0; o < BlockBytes; o += 4) begin
      if (!listed(b, o)) continue;
      last = o;
      low[o%PageBytes] = 1'b1;
      cand[o+4] = 1'b1;
    end
    for (int unsigned k = 1; k <= 3; k++) cand[last+4*k] = 1'b1;
    foreach (low[l]) begin
      for (int unsigned p = 1; p < BlockBytes / PageBytes; p++) cand[l+p*PageBytes] = 1'b1;
    end
    foreach (named[i]) cand[named[i]] = 1'b1;
    cand[BlockBytes-4] = 1'b1;
    foreach (cand[o]) if (o < BlockBytes && !listed(b, o)) q.push_back(o);
    return q;
  endfunction

  // ------------------------------------------------------------------ AXI subordinate reads
  task expect_unlisted(blk_e b, int unsigned o, string when);
    word_t a = blk_base(b) + o;
    word_t v;
    idscp_axi_pkg::axi_resp_e resp;
    string cat = {blk_name(b), "_unlisted"};
    env.host.read32(a, v, resp);
    if (!chk(
            cat,
            resp == idscp_axi_pkg::AXI_RESP_SLVERR && v === 32'h0,
            $sformatf(
                "%s: unlisted offset 0x%03h (0x%08h) answered %s with RDATA 0x%08h, expected %s",
                when,
                o,
                a,
                resp.name(),
                v,
                "SLVERR with RDATA 0")
        )) begin
      string ans = $sformatf("%s with RDATA 0x%08h", resp.name(), v);
      if (!failed[blk_name(b)].exists(o)) failed[blk_name(b)][o] = 0;
      failed[blk_name(b)][o]++;
      if (!failed_answer[blk_name(b)].exists(ans)) failed_answer[blk_name(b)][ans] = 0;
      failed_answer[blk_name(b)][ans]++;
    end
  endtask

  task expect_listed(blk_e b, int unsigned o, word_t exp, string what, string when);
    word_t a = blk_base(b) + o;
    word_t v;
    idscp_axi_pkg::axi_resp_e resp;
    if (!listed(b, o)) idscp_report::error(name, $sformatf("%s: 0x%03h is not listed", what, o));
    env.host.read32(a, v, resp);
    void'(chk(
        {
          blk_name(b), "_listed"
        },
        resp == idscp_axi_pkg::AXI_RESP_OKAY && v === exp,
        $sformatf(
            "%s: %s at 0x%08h answered %s with RDATA 0x%08h, expected OKAY with 0x%08h",
            when,
            what,
            a,
            resp.name(),
            v,
            exp)
    ));
  endtask

  // A write through the subordinate to a register that EXT may write (shared segment).
  task ext_write(blk_e b, int unsigned o, word_t v, string what);
    idscp_axi_pkg::axi_resp_e resp;
    env.host.write32(blk_base(b) + o, v, resp);
    void'(chk(
        {
          blk_name(b), "_listed"
        },
        resp == idscp_axi_pkg::AXI_RESP_OKAY,
        $sformatf(
            "write of %s (0x%08h) answered %s, expected OKAY", what, blk_base(b) + o, resp.name())
    ));
  endtask

  // An address outside every block: cat names the expected response.
  task expect_hole(word_t a, idscp_axi_pkg::axi_resp_e exp, string cat, string when);
    word_t v;
    idscp_axi_pkg::axi_resp_e resp;
    env.host.read32(a, v, resp);
    void'(chk(
        cat,
        resp == exp && v === 32'h0,
        $sformatf(
            "%s: 0x%08h answered %s with RDATA 0x%08h, expected %s with RDATA 0",
            when,
            a,
            resp.name(),
            v,
            exp.name())
    ));
  endtask

  // Memory self-test array k present in this configuration (memory self-test chapter, Arrays).
  function bit mbist_present(int unsigned k);
    if (k <= 2) return 1'b1;
    if (k <= 6) return ((k - 3) % 2) < env.cfg.ic_ways;
    if (k <= 14) return ((k - 7) % 2) < env.cfg.dc_ways;
    if (k == 15) return env.cfg.trace;
    return env.cfg.recovery && ((k - 16) / 2 + 1) <= env.cfg.num_cmp_harts;
  endfunction

  function word_t harts_mask();
    return ((word_t'(1) << (env.cfg.num_cmp_harts + 1)) - 1) & ~word_t'(1);
  endfunction

  // Documented reset values, read before the release (no error response has been given yet,
  // so the error management unit holds no record).
  task reset_values();
    int unsigned n = env.cfg.num_cmp_harts;
    int unsigned nb = env.cfg.emu_banks;
    string w = "reset";
    // Shared segment.
    expect_listed(BlkIntc, 32'h000, 0, "PRIO[0]", w);
    expect_listed(BlkIntc, 32'h0FC, 0, "PRIO[63]", w);
    expect_listed(BlkIntc, 32'h100, 0, "PENDING[0]", w);
    expect_listed(BlkIntc, 32'h184, 0, "EDGE[1]", w);
    expect_listed(BlkIntc, 32'h1C0, 0, "BUSERR", w);
    expect_listed(BlkIntc, 32'h200 + 32'h20 * n + 32'h8, 0, "T_THRESHOLD[N]", w);
    expect_listed(BlkTimer, 32'h004, 0, "MTIME_HI", w);
    expect_listed(BlkTimer, 32'h100, 32'hFFFF_FFFF, "MTIMECMP_LO[0]", w);
    expect_listed(BlkTimer, 32'h104 + 8 * n, 32'hFFFF_FFFF, "MTIMECMP_HI[N]", w);
    expect_listed(BlkTimer, 32'h200 + 4 * n, 0, "MSIP[N]", w);
    expect_listed(BlkEmu, 32'h000, 0, "B_STATUS[0]", w);
    expect_listed(BlkEmu, 32'h014, 32'h1, "B_CTRL[0]", w);
    expect_listed(BlkEmu, 32'h40 * (nb - 1) + 32'h14, 32'h1, "B_CTRL[B-1]", w);
    expect_listed(BlkEmu, 32'h800, 0, "SUMMARY", w);
    expect_listed(BlkEmu, 32'h804, 0, "EMU_STALE_CLEARS", w);
    expect_listed(BlkStatus, 32'h000, 32'h1, "TCM (initialisation done)", w);
    expect_listed(BlkStatus, 32'h010, 32'h1, "IC_CTRL", w);
    expect_listed(BlkStatus, 32'h014, 32'h3, "DC_CTRL", w);
    if (env.cfg.wb_dcache) expect_listed(BlkStatus, 32'h018, 0, "DC_SCRUB", w);
    expect_listed(BlkStatus, 32'h020, 0, "VOTER", w);
    expect_listed(BlkHeartbeat, 32'h000, 0, "SET (reads 0)", w);
    expect_listed(BlkHeartbeat, 32'h004, 0, "FLAGS", w);
    // Private segment.
    expect_listed(BlkRunctl, 32'h000, 0, "RUN", w);
    if (env.cfg.recovery) expect_listed(BlkRunctl, 32'h008, 0, "ROLLBACK (reads 0)", w);
    expect_listed(BlkRunctl, 32'h00C, 32'h400, "QUIESCE_TIMEOUT", w);
    expect_listed(BlkRunctl, 32'h010, 0, "EVENT", w);
    expect_listed(BlkRunctl, 32'h044, 0, "RESTART_PC[1]", w);
    expect_listed(BlkWdt, 32'h000, 0, "CTRL", w);
    expect_listed(BlkWdt, 32'h008, 32'hFFFF, "STAGE1", w);
    expect_listed(BlkWdt, 32'h00C, 32'hF_FFFF, "STAGE2", w);
    expect_listed(BlkWdt, 32'h010, 0, "MONITOR", w);
    expect_listed(BlkWdt, 32'h01C, 0, "RESET_CAUSE", w);
    expect_listed(BlkCtq, 32'h000, 0, "CONFIG", w);
    expect_listed(BlkCtq, 32'h004, 0, "PUSH (reads 0)", w);
    expect_listed(BlkCtq, 32'h008, 0, "CMD (reads 0)", w);
    expect_listed(BlkCtq, 32'h00C, 0, "STATUS", w);
    expect_listed(BlkTcmCfg, 32'h000, env.cfg.dtcm_bytes * 7 / 8, "PRIV_BASE", w);
    expect_listed(BlkTcmCfg, 32'h004, env.cfg.dtcm_bytes / 8, "PRIV_SIZE", w);
    expect_listed(BlkTcmCfg, 32'h008, 0, "LOCK", w);
    expect_listed(BlkTcmCfg, 32'h00C, 16, "STARVE", w);
    expect_listed(BlkTcmCfg, 32'h010, 0, "SCRUB", w);
    expect_listed(BlkTcmCfg, 32'h014, 0, "SCRUB_COUNT", w);
    if (env.cfg.mbist) expect_listed(BlkTcmCfg, 32'h028, 0, "REMAP[2]", w);
    expect_listed(BlkSegTab, 32'h000, 32'h0002_0000, "SEG[0]", w);
    expect_listed(BlkSegTab, 32'h020, 32'h0002_0008, "SEG[8]", w);
    expect_listed(BlkSegTab, 32'h03C, 32'h0002_000F, "SEG[15]", w);
    expect_listed(BlkSegTab, 32'h100, 32'h0000_1000, "TIMEOUT", w);
    expect_listed(BlkSegTab, 32'h104, 0, "XTAB", w);
    expect_listed(BlkInject, 32'h000, 0, "INJ[0]", w);
    expect_listed(BlkInject, 4 * (inj_count() - 1), 0, "INJ[K-1]", w);
    if (env.cfg.recovery) begin
      expect_listed(BlkCmpCore, 32'h000, harts_mask(), "RCV_ENABLE", w);
      expect_listed(BlkCmpCore, 32'h004, env.cfg.rcv_log_entries / 2, "RCV_INTERVAL", w);
      expect_listed(BlkCmpCore, 32'h008, 0, "RCV_WDT_ENABLE", w);
      expect_listed(BlkCmpCore, 32'h100 + 32'h10 * (n - 1), 0, "RCV_CKPT_PC[N]", w);
      expect_listed(BlkCmpCore, 32'h104, 0, "RCV_STATUS[1]", w);
    end
    if (env.cfg.zihpm) begin
      expect_listed(BlkCmpCore, 32'h810, 0, "MCOUNTINHIBIT of hart 1", w);
      expect_listed(BlkCmpCore, 32'h814, 0, "OVERFLOW of hart 1", w);
      expect_listed(BlkCmpCore, 32'h860, 0, "MHPMEVENT[3] of hart 1", w);
      expect_listed(BlkCmpCore, 32'h800 + PageBytes * (n - 1) + 32'h9C, 0,
                    "MHPMEVENTH[10] of hart N", w);
    end
    if (env.cfg.mbist) mbist_values(w);
    expect_listed(BlkAxis, 32'h000, 32'h2, "BOOT_CTRL (boot-hold strap 1, release 0)", w);
  endtask

  task mbist_values(string w);
    expect_listed(BlkMbist, 32'h000, 0, "MBIST_CTRL", w);
    expect_listed(BlkMbist, 32'h004, MbistStatusReset, "MBIST_STATUS", w);
    expect_listed(BlkMbist, 32'h008, 0, "MBIST_SEL", w);
    for (int unsigned k = 0; k < MbistArrays; k++) begin
      expect_listed(BlkMbist, 32'h010 + 8 * k, word_t'(mbist_present(k)), $sformatf("RESULT[%0d]", k
                    ), w);
      expect_listed(BlkMbist, 32'h014 + 8 * k, 0, $sformatf("FAIL_BIT[%0d]", k), w);
    end
  endtask

  // After the program: the firmware's values, values written here, and unchanged registers
  // with a non-zero value (so that a decoder that answers an unlisted offset from a register
  // shows its data).
  task boot_values();
    int unsigned n = env.cfg.num_cmp_harts;
    int unsigned s = env.cfg.irq_sources;
    word_t src_lo = (s >= 32) ? 32'hFFFF_FFFF : ((word_t'(1) << s) - 1);
    word_t src_hi = (s >= 64) ? 32'hFFFF_FFFF : (s <= 32) ? 32'h0 : ((word_t'(1) << (s - 32)) - 1);
    string w = "after the program";
    // Interrupt controller: priorities of every slot, edge modes, target enables and
    // thresholds written through the subordinate (no source is pending: nothing is delivered).
    for (int unsigned k = 0; k < 64; k++) ext_write(BlkIntc, 4 * k, (k % 7) + 1, "PRIO");
    ext_write(BlkIntc, 32'h180, 32'hA5C3_5A3C, "EDGE[0]");
    ext_write(BlkIntc, 32'h184, 32'h3CA5_C35A, "EDGE[1]");
    for (int unsigned t = 0; t <= n; t++) begin
      ext_write(BlkIntc, 32'h200 + 32'h20 * t, 32'h1234_5678 ^ t, "T_ENABLE_LO");
      ext_write(BlkIntc, 32'h204 + 32'h20 * t, 32'h8765_4321 ^ t, "T_ENABLE_HI");
      ext_write(BlkIntc, 32'h208 + 32'h20 * t, (t % 7) + 1, "T_THRESHOLD");
    end
    for (int unsigned k = 0; k < 64; k++)
      expect_listed(BlkIntc, 4 * k, (k < s) ? (k % 7) + 1 : 0, $sformatf("PRIO[%0d]", k), w);
    expect_listed(BlkIntc, 32'h180, 32'hA5C3_5A3C & src_lo, "EDGE[0]", w);
    expect_listed(BlkIntc, 32'h184, 32'h3CA5_C35A & src_hi, "EDGE[1]", w);
    for (int unsigned t = 0; t <= n; t++) begin
      expect_listed(BlkIntc, 32'h200 + 32'h20 * t, (32'h1234_5678 ^ t) & src_lo, $sformatf(
                    "T_ENABLE_LO[%0d]", t), w);
      expect_listed(BlkIntc, 32'h204 + 32'h20 * t, (32'h8765_4321 ^ t) & src_hi, $sformatf(
                    "T_ENABLE_HI[%0d]", t), w);
      expect_listed(BlkIntc, 32'h208 + 32'h20 * t, (t % 7) + 1, $sformatf("T_THRESHOLD[%0d]", t),
                    w);
    end
    expect_listed(BlkTimer, 32'h100 + 8 * n, 32'hFFFF_FFFF, "MTIMECMP_LO[N]", w);
    expect_listed(BlkEmu, 32'h014, 32'h1, "B_CTRL[0]", w);
    expect_listed(BlkStatus, 32'h010, 32'h1, "IC_CTRL", w);
    expect_listed(BlkStatus, 32'h014, 32'h3, "DC_CTRL", w);
    expect_listed(BlkRunctl, 32'h000, hart_mask, "RUN (firmware: the started harts)", w);
    expect_listed(BlkRunctl, 32'h044, cmp_entry, "RESTART_PC[1] (firmware)", w);
    expect_listed(BlkRunctl, 32'h00C, 32'h400, "QUIESCE_TIMEOUT", w);
    expect_listed(BlkWdt, 32'h008, 32'hFFFF, "STAGE1", w);
    expect_listed(BlkWdt, 32'h00C, 32'hF_FFFF, "STAGE2", w);
    expect_listed(BlkTcmCfg, 32'h000, env.cfg.dtcm_bytes * 7 / 8, "PRIV_BASE", w);
    expect_listed(BlkTcmCfg, 32'h00C, 16, "STARVE", w);
    expect_listed(BlkSegTab, 32'h000, 32'h0002_0000, "SEG[0]", w);
    expect_listed(BlkSegTab, 32'h020, Seg8Boot, "SEG[8] (firmware)", w);
    expect_listed(BlkSegTab, 32'h024, Seg9Boot, "SEG[9] (firmware)", w);
    expect_listed(BlkSegTab, 32'h100, 32'h0000_1000, "TIMEOUT", w);
    if (env.cfg.recovery) begin
      expect_listed(BlkCmpCore, 32'h000, harts_mask(), "RCV_ENABLE", w);
      expect_listed(BlkCmpCore, 32'h004, env.cfg.rcv_log_entries / 2, "RCV_INTERVAL", w);
    end
    if (env.cfg.mbist) mbist_values(w);
    expect_listed(BlkAxis, 32'h000, 32'h3, "BOOT_CTRL (boot-hold strap 1, release 1)", w);
  endtask

  // Every unlisted offset of every present block.
  task sweep(string when);
    int unsigned total = 0;
    for (int unsigned i = 0; i < NumBlks; i++) begin
      blk_e   b = blk_e'(i);
      off_q_t offs;
      if (!blk_present(b)) begin
        idscp_report::info(name, $sformatf(
                           "%s: block %s absent in this configuration (a hole)", when, blk_name(b)
                           ));
        continue;
      end
      offs = unlisted_offsets(b);
      foreach (offs[k]) expect_unlisted(b, offs[k], when);
      total += offs.size();
      idscp_report::info(name, $sformatf(
                         "%s: block %s (0x%08h): %0d unlisted offsets read",
                         when,
                         blk_name(
                             b
                         ),
                         blk_base(
                             b
                         ),
                         offs.size()
                         ));
    end
    idscp_report::info(name, $sformatf("%s: %0d unlisted offsets read in all", when, total));
  endtask

  // Unassigned 4 KB windows inside the segments (the fabric's error: SLVERR) and addresses
  // outside every region of the subordinate (DECERR).
  task holes(string when);
    word_t seg[$];
    word_t map[$];
    seg = {
      32'h0020_5000,
      32'h0020_5004,
      32'h0020_8104,
      32'h0020_FFFC,
      32'h0021_7000,
      32'h0021_7004,
      32'h0021_7FFC,
      32'h0021_9000,
      32'h0021_C104,
      32'h0021_FFFC
    };
    if (!blk_present(BlkCmpCore)) seg = {seg, 32'h0021_6000, 32'h0021_6004, 32'h0021_6800};
    if (!blk_present(BlkMbist)) seg = {seg, 32'h0021_8000, 32'h0021_8004, 32'h0021_8104};
    map = {32'h0022_1000, 32'h0022_1004, 32'h0023_0004, 32'h003F_FFFC};
    foreach (seg[i]) expect_hole(seg[i], idscp_axi_pkg::AXI_RESP_SLVERR, "seg_holes", when);
    foreach (map[i]) expect_hole(map[i], idscp_axi_pkg::AXI_RESP_DECERR, "map_holes", when);
  endtask

  // ------------------------------------------------------------------ APB debug port
  task apb_expect_error(logic [11:0] a, string cat, string what, string when);
    logic [31:0] v;
    logic err;
    env.apb.access(1'b0, a, '0, 4'h0, v, err);
    void'(chk(
        cat,
        err === 1'b1 && v === 32'h0,
        $sformatf(
            "%s: APB read of %s 0x%03h: PSLVERR %b PRDATA 0x%08h, expected PSLVERR 1 PRDATA 0",
            when,
            what,
            a,
            err,
            v)
    ));
  endtask

  task apb_expect_value(logic [11:0] a, word_t exp, string cat, string what, string when);
    logic [31:0] v;
    logic err;
    env.apb.access(1'b0, a, '0, 4'h0, v, err);
    void'(chk(
        cat,
        err === 1'b0 && v === exp,
        $sformatf(
            "%s: APB read of %s at 0x%03h: PSLVERR %b PRDATA 0x%08h, expected 0 and 0x%08h",
            when,
            what,
            a,
            err,
            v,
            exp)
    ));
  endtask

  task apb_checks(string when);
    int unsigned n = env.cfg.num_cmp_harts;
    logic [11:0] hart_end = 12'(DmHartBase + DmHartBytes * (n + 1));
    // Low bytes of the window registers, for the debug port's holes above the hart blocks.
    logic [7:0] win_low[$] = {
      8'h00, 8'h04, 8'h08, 8'h0C, 8'h10, 8'h14, 8'h80, 8'h84, 8'hA4, 8'hB0, 8'hF8, 8'hFC
    };
    // Debug module's own blocks.
    apb_expect_value(DmId, DmIdValue, "apb_dm_listed", "ID", when);
    apb_expect_value(DmHarts, word_t'(n + 1), "apb_dm_listed", "HARTS", when);
    apb_expect_value(DmHalted, 0, "apb_dm_listed", "HALTED", when);
    apb_expect_value(DmSbCtrl, DmSbCtrlReset, "apb_dm_listed", "SB_CTRL", when);
    apb_expect_value(DmHartBase + 12'h004, 0, "apb_dm_listed", "HART_STATUS[0]", when);
    for (logic [11:0] a = 12'h00C; a <= 12'h03C; a += 4)
      apb_expect_error(a, "apb_dm_unlisted", "module block hole", when);
    for (logic [11:0] a = 12'h04C; a <= 12'h07C; a += 4)
      apb_expect_error(a, "apb_dm_unlisted", "system bus block hole", when);
    for (logic [11:0] a = hart_end; a < hart_end + DmHartBytes; a += 4)
      apb_expect_error(a, "apb_dm_unlisted", "hart block past hart N", when);
    apb_expect_error(12'h3FC, "apb_dm_unlisted", "hart block past hart N", when);
    for (int unsigned p = 3; p < 16; p++) begin
      if (p == 4) continue;
      foreach (win_low[i])
      apb_expect_error({4'(p), win_low[i]}, "apb_dm_unlisted", "hole with a window's low byte",
                       when);
    end
    // Instruction trace window (trace chapter, Registers).
    if (env.cfg.trace) begin
      apb_expect_value(12'h080, 0, "apb_trace_listed", "TR_CTRL", when);
      apb_expect_value(12'h084, 32'h3, "apb_trace_listed", "TR_FILTER", when);
      apb_expect_value(12'h090, 0, "apb_trace_listed", "TR_STATUS", when);
      apb_expect_value(12'h0A4, {12'h0, 4'(n + 1), 16'(env.cfg.trace_ram_bytes / 8)},
                       "apb_trace_listed", "TR_CFG", when);
      for (logic [11:0] a = TraceHoleLo; a <= TraceHi; a += 4)
      apb_expect_error(a, "apb_trace_unlisted", "trace window offset past TR_AXI_WPTR", when);
    end else begin
      for (logic [11:0] a = TraceLo; a <= TraceHi; a += 4)
      apb_expect_error(a, "apb_trace_unlisted", "trace window without Cfg.trace", when);
    end
    // Memory self-test window (memory self-test chapter, Registers).
    if (env.cfg.mbist) begin
      apb_expect_value(MbistWin + 12'h000, 0, "apb_mbist_listed", "MBIST_CTRL", when);
      apb_expect_value(MbistWin + 12'h004, MbistStatusReset, "apb_mbist_listed", "MBIST_STATUS",
                       when);
      apb_expect_value(MbistWin + 12'h008, 0, "apb_mbist_listed", "MBIST_SEL", when);
      for (int unsigned k = 0; k < MbistArrays; k++) begin
        apb_expect_value(MbistWin + 12'(32'h010 + 8 * k), word_t'(mbist_present(k)),
                         "apb_mbist_listed", $sformatf("RESULT[%0d]", k), when);
        apb_expect_value(MbistWin + 12'(32'h014 + 8 * k), 0, "apb_mbist_listed", $sformatf(
                         "FAIL_BIT[%0d]", k), when);
      end
      apb_expect_error(MbistWin + 12'h00C, "apb_mbist_unlisted", "unlisted window offset", when);
      foreach (win_low[i]) begin
        logic [11:0] a = {4'h4, win_low[i]};
        for (int unsigned j = 1; j < 4; j++)
        apb_expect_error(a + 12'(j), "apb_mbist_unlisted", "window byte address", when);
      end
    end else begin
      apb_expect_error(MbistWin + 12'h00C, "apb_mbist_unlisted", "window without Cfg.mbist", when);
      foreach (win_low[i])
      apb_expect_error({4'h4, win_low[i]}, "apb_mbist_unlisted", "window without Cfg.mbist", when);
    end
  endtask

  // ------------------------------------------------------------------ flow
  // Per block: the failing offsets (16 a line, each read in both sweeps) and their answers.
  function void summary();
    foreach (failed[b]) begin
      string s = "";
      int unsigned k = 0;
      idscp_report::info(name, $sformatf(
                         "block %s: %0d unlisted offsets failed:", b, failed[b].num()));
      foreach (failed[b][o]) begin
        s = {s, $sformatf(" 0x%03h", o)};
        if (++k % OffsetsPerLine == 0 || k == failed[b].num()) begin
          idscp_report::info(name, $sformatf("block %s:%s", b, s));
          s = "";
        end
      end
      foreach (failed_answer[b][a]) begin
        idscp_report::info(name, $sformatf(
                           "block %s: %0d failing reads answered %s", b, failed_answer[b][a], a));
      end
    end
    foreach (checks[c]) idscp_report::info(name, $sformatf("check %s: %0d reads", c, checks[c]));
  endfunction

  virtual task before_release();
    reset_values();
    apb_checks("before the release");
    sweep("before the release");
    holes("before the release");
  endtask

  virtual task body();
    bit all_in;
    reset_and_boot();
    wait_verdicts(all_in);
    check_results();
    boot_values();
    sweep("after the program");
    holes("after the program");
    apb_checks("after the program");
    summary();
  endtask

endclass
