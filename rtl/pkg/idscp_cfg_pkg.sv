// idscp_cfg_pkg: configuration of the Idaho-SCP complex.
// One packed struct, cfg_t, carries every size and count of the complex. The top level takes one
// parameter of this type; every unit derives its sizes from it. Two values are shipped:
// CfgServerMain (the full complex) and CfgBringupMin (the smallest configuration).
// cfg_check() returns 1 for a legal combination; every module that takes cfg_t asserts it at
// elaboration through `IDSCP_STATIC_ASSERT.
package idscp_cfg_pkg;

  // Upper bounds of the configurable counts. Interface structs in idscp_pkg are sized by these.
  localparam int unsigned MaxCmpHarts = 7;  // compute harts (hart ids 1..7)
  localparam int unsigned MaxIrqSrcs = 64;  // external interrupt sources
  localparam int unsigned MaxEmuBanks = 8;  // error record banks
  localparam int unsigned MaxMshrs = 8;  // D-cache miss status holding registers
  localparam int unsigned MaxGshareEntries = 512;
  localparam int unsigned MaxRasEntries = 8;
  localparam int unsigned MaxErrSrcs = 32;  // error source ids (idscp_pkg::err_src_e)
  localparam int unsigned EmuBankIdxW = 3;  // bank index of an error source

  // Fixed geometry shared by both configurations.
  localparam int unsigned LineBytes = 32;  // cache line size
  localparam int unsigned FetchBytes = 8;  // fetch block size (64 bits)

  typedef struct packed {
    int unsigned num_cmp_harts;  // compute harts, 1..MaxCmpHarts
    int unsigned itcm_bytes;  // ITCM size, power of two
    int unsigned dtcm_bytes;  // DTCM size, power of two, split into two banks
    int unsigned ic_bytes;  // I-cache size
    int unsigned ic_ways;  // I-cache associativity, 1 or 2
    int unsigned dc_bytes;  // D-cache size
    int unsigned dc_ways;  // D-cache associativity, 1 or 2
    int unsigned gshare_entries;  // two-bit counters of the gshare predictor
    int unsigned btb_entries;  // branch target buffer entries (fully associative)
    int unsigned ras_entries;  // return stack entries per hart
    int unsigned fetch_buf_entries;  // fetch buffer entries (64-bit blocks) per hart
    int unsigned ctq_entries;  // context transfer queue entries
    int unsigned mshrs;  // D-cache MSHRs (each with a line fill buffer)
    int unsigned sb_entries;  // store buffer entries (aligned doublewords)
    int unsigned emu_banks;  // error record banks
    int unsigned irq_sources;  // external interrupt sources
    int unsigned irq_prio_levels;  // interrupt priority levels (1..levels, 0 = off)
    int unsigned pmp_regions;  // control-core PMP regions
    int unsigned axi_outstanding;  // AXI manager outstanding transactions
    // Next-release features: a disabled feature leaves no logic.
    bit zb_ext;  // Zba, Zbb, Zbc and Zbs on the compute harts
    bit axi_exclusive;  // LR.W, SC.W and AMOs as AXI exclusive accesses (exclusive segments)
    bit trace;  // instruction trace encoder of every hart, with its funnel and trace RAM
    int unsigned trace_ram_bytes;  // trace RAM size (64-bit words), used when trace is set
    bit recovery;  // checkpoint and rollback unit of every compute hart
    int unsigned rcv_log_entries;  // recovery buffer entries per hart, used when recovery is set
    bit wb_dcache;  // write-back D-cache (write-back segments, eviction buffer, Zicbom)
    bit zihpm;  // hardware performance monitors (Zihpm) on every hart, the control core included
    bit rtm;  // redundant-thread mode: harts (1,2), (3,4), ... paired
    int unsigned rtm_lvq_entries;  // load value queue entries per pair, used when rtm is set
    int unsigned rtm_scq_entries;  // store compare queue entries per pair, used when rtm is set
    bit mbist;  // memory built-in self-test and TCM row remap
    bit clock_gating;  // architectural clock gating (register files, front end, divider, fill
                       // buffers, debug module)
    // Record bank of each error source, indexed by idscp_pkg::err_src_e (entries of unused
    // source ids are 0). Every entry must be below emu_banks.
    logic [MaxErrSrcs-1:0][EmuBankIdxW-1:0] emu_bank_of_src;
  } cfg_t;

  // Source-to-bank tables. Source ids (idscp_pkg::err_src_e): 0 ITCM, 1 DTCM, 2 I-cache,
  // 3 D-cache, 4 compute register files, 5 control-core voters, 6 context-queue voters, 7 AXI
  // manager, 8 firewall, 9 watchdog, 10 quiesce time-out, 11 AXI subordinate, 12 watchdog
  // voters, 13 run-controller voters, 14 EMU voters, 15 interrupt-controller voters,
  // 16 register-bus voters, 17 compute-hart recovery (rollbacks), 18 redundant-thread mismatch;
  // 19..31 are not assigned.
  // Eight banks: 0 ITCM, 1 DTCM, 2 I-cache, 3 D-cache, 4 register files, recovery and
  // redundant-thread mismatches, 5 voters, 6 AXI, 7 firewall, watchdog and quiesce.
  localparam logic [MaxErrSrcs-1:0][EmuBankIdxW-1:0] EmuBankMap8 = '{
      31: 3'd7,
      30: 3'd7,
      29: 3'd7,
      28: 3'd7,
      27: 3'd7,
      26: 3'd7,
      25: 3'd7,
      24: 3'd7,
      23: 3'd7,
      22: 3'd7,
      21: 3'd7,
      20: 3'd7,
      19: 3'd7,
      18: 3'd4,
      17: 3'd4,
      16: 3'd5,
      15: 3'd5,
      14: 3'd5,
      13: 3'd5,
      12: 3'd5,
      11: 3'd6,
      10: 3'd7,
      9: 3'd7,
      8: 3'd7,
      7: 3'd6,
      6: 3'd5,
      5: 3'd5,
      4: 3'd4,
      3: 3'd3,
      2: 3'd2,
      1: 3'd1,
      0: 3'd0
  };
  // Two banks: 0 the protected arrays (TCMs, caches, register files), 1 everything else.
  localparam logic [MaxErrSrcs-1:0][EmuBankIdxW-1:0] EmuBankMap2 = '{
      31: 3'd1,
      30: 3'd1,
      29: 3'd1,
      28: 3'd1,
      27: 3'd1,
      26: 3'd1,
      25: 3'd1,
      24: 3'd1,
      23: 3'd1,
      22: 3'd1,
      21: 3'd1,
      20: 3'd1,
      19: 3'd1,
      18: 3'd1,
      17: 3'd1,
      16: 3'd1,
      15: 3'd1,
      14: 3'd1,
      13: 3'd1,
      12: 3'd1,
      11: 3'd1,
      10: 3'd1,
      9: 3'd1,
      8: 3'd1,
      7: 3'd1,
      6: 3'd1,
      5: 3'd1,
      4: 3'd0,
      3: 3'd0,
      2: 3'd0,
      1: 3'd0,
      0: 3'd0
  };

  localparam cfg_t CfgServerMain = '{
      num_cmp_harts: 4,
      itcm_bytes: 64 * 1024,
      dtcm_bytes: 128 * 1024,
      ic_bytes: 16 * 1024,
      ic_ways: 2,
      dc_bytes: 16 * 1024,
      dc_ways: 2,
      gshare_entries: 512,
      btb_entries: 32,
      ras_entries: 4,
      fetch_buf_entries: 2,
      ctq_entries: 16,
      mshrs: 4,
      sb_entries: 8,
      emu_banks: 8,
      irq_sources: 64,
      irq_prio_levels: 7,
      pmp_regions: 4,
      axi_outstanding: 8,
      zb_ext: 1'b1,
      axi_exclusive: 1'b1,
      trace: 1'b1,
      trace_ram_bytes: 8 * 1024,
      recovery: 1'b1,
      rcv_log_entries: 32,
      wb_dcache: 1'b1,
      zihpm: 1'b1,
      rtm: 1'b1,
      rtm_lvq_entries: 16,
      rtm_scq_entries: 8,
      mbist: 1'b1,
      clock_gating: 1'b1,
      emu_bank_of_src: EmuBankMap8
  };

  localparam cfg_t CfgBringupMin = '{
      num_cmp_harts: 2,
      itcm_bytes: 4 * 1024,
      dtcm_bytes: 4 * 1024,
      ic_bytes: 1024,
      ic_ways: 1,
      dc_bytes: 1024,
      dc_ways: 1,
      gshare_entries: 128,
      btb_entries: 8,
      ras_entries: 4,
      fetch_buf_entries: 2,
      ctq_entries: 4,
      mshrs: 2,
      sb_entries: 8,
      emu_banks: 2,
      irq_sources: 16,
      irq_prio_levels: 7,
      pmp_regions: 4,
      axi_outstanding: 8,
      zb_ext: 1'b0,
      axi_exclusive: 1'b0,
      trace: 1'b0,
      trace_ram_bytes: 0,
      recovery: 1'b0,
      rcv_log_entries: 0,
      wb_dcache: 1'b0,
      zihpm: 1'b0,
      rtm: 1'b0,
      rtm_lvq_entries: 0,
      rtm_scq_entries: 0,
      mbist: 1'b0,
      clock_gating: 1'b0,
      emu_bank_of_src: EmuBankMap2
  };

  function automatic bit is_pow2(int unsigned value);
    return (value != 0) && ((value & (value - 1)) == 0);
  endfunction

  // Legal combinations. TCM sizes are limited by the 1 MB TCM windows of the address map.
  function automatic bit cfg_check(cfg_t cfg);
    bit ok;
    ok = 1'b1;
    ok &= (cfg.num_cmp_harts >= 1) && (cfg.num_cmp_harts <= MaxCmpHarts);
    ok &= is_pow2(cfg.itcm_bytes) && (cfg.itcm_bytes >= 1024) && (cfg.itcm_bytes <= 1024 * 1024);
    ok &= is_pow2(cfg.dtcm_bytes) && (cfg.dtcm_bytes >= 1024) && (cfg.dtcm_bytes <= 1024 * 1024);
    ok &= (cfg.ic_ways == 1) || (cfg.ic_ways == 2);
    ok &= (cfg.dc_ways == 1) || (cfg.dc_ways == 2);
    ok &= is_pow2(cfg.ic_bytes) && (cfg.ic_bytes >= LineBytes * cfg.ic_ways * 4);
    ok &= is_pow2(cfg.dc_bytes) && (cfg.dc_bytes >= LineBytes * cfg.dc_ways * 4);
    ok &= is_pow2(cfg.gshare_entries) && (cfg.gshare_entries >= 16) && (cfg.gshare_entries <= 512);
    ok &= is_pow2(cfg.btb_entries) && (cfg.btb_entries >= 2) && (cfg.btb_entries <= 64);
    ok &= is_pow2(cfg.ras_entries) && (cfg.ras_entries >= 2) && (cfg.ras_entries <= 8);
    ok &= (cfg.fetch_buf_entries == 2);
    ok &= is_pow2(cfg.ctq_entries) && (cfg.ctq_entries >= 2) && (cfg.ctq_entries <= 64);
    ok &= (cfg.mshrs >= 1) && (cfg.mshrs <= MaxMshrs);
    ok &= is_pow2(cfg.sb_entries) && (cfg.sb_entries >= 2) && (cfg.sb_entries <= 16);
    ok &= (cfg.emu_banks >= 1) && (cfg.emu_banks <= MaxEmuBanks);
    ok &= (cfg.irq_sources >= 1) && (cfg.irq_sources <= MaxIrqSrcs);
    ok &= (cfg.irq_prio_levels == 7);
    ok &= (cfg.pmp_regions == 4);
    ok &= (cfg.axi_outstanding >= 1) && (cfg.axi_outstanding <= 8);
    ok &= !cfg.trace || is_pow2(cfg.trace_ram_bytes);
    ok &= !cfg.trace || ((cfg.trace_ram_bytes >= 1024) && (cfg.trace_ram_bytes <= 64 * 1024));
    ok &= !cfg.recovery || is_pow2(cfg.rcv_log_entries);
    ok &= !cfg.recovery || ((cfg.rcv_log_entries >= 8) && (cfg.rcv_log_entries <= 64));
    // Redundant-thread pairs roll back to a common checkpoint: the mode needs the recovery unit
    // and an even number of compute harts.
    ok &= !cfg.rtm || (cfg.recovery && (cfg.num_cmp_harts % 2 == 0));
    ok &= !cfg.rtm || is_pow2(cfg.rtm_lvq_entries);
    ok &= !cfg.rtm || ((cfg.rtm_lvq_entries >= 4) && (cfg.rtm_lvq_entries <= 64));
    ok &= !cfg.rtm || is_pow2(cfg.rtm_scq_entries);
    ok &= !cfg.rtm || ((cfg.rtm_scq_entries >= 2) && (cfg.rtm_scq_entries <= 16));
    for (int unsigned src = 0; src < MaxErrSrcs; src++) begin
      ok &= (int'(cfg.emu_bank_of_src[src]) < int'(cfg.emu_banks));
    end
    return ok;
  endfunction

  // Harts in interrupt control and debug: the control core (hart 0) and the compute harts.
  function automatic int unsigned num_harts(cfg_t cfg);
    return cfg.num_cmp_harts + 1;
  endfunction

endpackage
