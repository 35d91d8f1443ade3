// idscp_top_sup_upset_test: single-event upsets of the triplicated supervision units at the top
// level. In each of two runs, one copy of four registers is inverted in one bit for one cycle
// of its unit's clock, at different times (probes: idscp_top_sup_upset_probes.svh): the
// watchdog count (clk_aon), an EMU record field (the record address of bank 0), an
// interrupt-controller pending bit and a run-controller run bit, in this order; their voter
// sources are 12, 14, 15 and 13 (register chapter, bank of each error source).
// Run 1: the supervised CRC32 workload of the fault-injection campaign (firmware seu_cc: the EMU
// handler that reads and clears every record and logs its source, the watchdog monitoring the
// harts with kicks gated by their heartbeats; program seu_crc: CRC32 on compute harts 1..4 from
// cacheable external memory, with heartbeats), the upsets at fixed cycles after the control
// core's RC_RUN write that starts the harts, while the harts run their CRC loops and the
// firmware's supervision loop polls the EMU (it starts with that write; the firmware's setup
// before it, its own CRC32 and the watchdog's configuration, takes some 9,700 cycles after the
// boot release, and a record that arrives then stays valid until the loop's first turn).
// Run 2: the control core's 32-word context broadcast to the compute harts (the programs of
// top_ctq's placement run cc_ctq_p0 and ctq_cmp_p0), the upsets at fixed cycles after the
// queue accepts the CONFIG write, while the broadcast runs.
// Checks:
//   result   each run's results unchanged: the control core's verdict and every hart's result
//            and done words (the CRC32 of run 1 against an independent computation, the
//            broadcast's words checked by each hart), no watchdog restart and no abandoned
//            hart in run 1, the retire streams against the reference model (idscp_top_sys_sb)
//   voter    each upset gives exactly one event on its unit's voter port of the EMU, with its
//            source and the corrected severity, and no other voter port fires (over the run)
//   record   no EMU record lost or invented: run 1, the firmware read one record per upset,
//            with exactly the upsets' sources, and no overflow, and at each upset the voters'
//            bank held no valid record (the handler had taken the previous one); both runs, the
//            voter bank's corrected counter (B_CE_COUNT) counts one per upset; run 2, the voter
//            bank's record holds the source of the voter event that reached the EMU first, with
//            the corrected severity and overflow set by the later ones (register chapter: an
//            event of equal severity sets overflow); no event on any other EMU port
//   waiting  an upset whose unit's triplication has not landed (its define in the probes is not
//            set): not performed, reported as waiting for that unit
// Expected values come from the register chapter (voter sources, the voter bank of each
// configuration, the record and counter rules) and from the programs' own checks.
class idscp_top_sup_upset_test extends idscp_top_sys_test;

  localparam longint unsigned RunCycles = 400000;
  // Voter source and EMU port of each upset (register chapter: err_src_e and its bank).
  localparam int unsigned UpSrc[SupNumUpsets] = '{12, 14, 15, 13};
  localparam int unsigned UpPort[SupNumUpsets] = '{
      idscp_pkg::ERR_PORT_WDT_VOTER,
      idscp_pkg::ERR_PORT_EMU_VOTER,
      idscp_pkg::ERR_PORT_INTC_VOTER,
      idscp_pkg::ERR_PORT_RC_VOTER
  };
  localparam string UpName[SupNumUpsets] = '{
      "watchdog count",
      "EMU record field",
      "interrupt-controller pending bit",
      "run-controller run bit"
  };
  localparam string UpUnit[SupNumUpsets] = '{"rtl/wdt", "rtl/emu", "rtl/intc", "rtl/runctl"};
  // Upset cycles: run 1 after the RC_RUN write that starts the compute harts (their CRC loops
  // and the supervision loop take about 19,500 cycles from there; the firmware's handler has
  // read and cleared a record at most about 400 cycles after its event, a loop turn of 190 to
  // 240 cycles and about 170 for the read and the clear, so 5,000 cycles apart each upset's
  // record is taken before the next one's event), run 2 after the CONFIG write (the broadcast
  // takes about 180 cycles).
  localparam longint unsigned Run1At[SupNumUpsets] = '{1000, 6000, 11000, 16000};
  localparam longint unsigned Run2At[SupNumUpsets] = '{10, 50, 90, 130};
  // Cycles from the last upset of a run to the voter events at the EMU's ports (the watchdog's
  // event crosses from clk_aon), at most.
  localparam int unsigned VoterWindow = 64;
  localparam int unsigned VoterBank = SupVoterBank;
  localparam word_t EmuBase = 32'h0020_2000;
  localparam word_t EmuBankStride = 32'h40;
  localparam word_t EmuCeCount = 32'h0C;
  localparam word_t EmuSummary = EmuBase + 32'h800;
  // seu_test.h: log words and CRC parameters.
  localparam word_t SeuLogBase = MboxBase + 32'hE0;
  localparam int unsigned LogCcCrc = 0;
  localparam int unsigned LogEmuRecords = 1;
  localparam int unsigned LogEmuSources = 2;
  localparam int unsigned LogRestarts = 3;
  localparam int unsigned LogOverflows = 5;
  localparam int unsigned LogGaveUp = 6;
  localparam int unsigned SeuCcBytes = 64;
  localparam word_t SeuCcSeed = 32'h2468_ACE1;
  localparam int unsigned SeuCmpBytes = 32;
  localparam word_t SeuCmpSeed = 32'h1234_5678;
  localparam word_t SeuCmpStep = 32'h9E37_79B9;
  localparam int unsigned SeuHarts = 32'h1E;

  int unsigned landed = 0;  // upsets performed in each run
  int unsigned first_landed = 0;  // the first of them

  function new(string name, idscp_top_env env);
    super.new(name, env);
  endfunction

  function void fail(string chk, string msg);
    idscp_report::error(name, $sformatf("check %s: %s", chk, msg));
  endfunction

  static function word_t crc32(byte unsigned b[$]);
    word_t crc = '1;
    foreach (b[i]) begin
      crc ^= word_t'(b[i]);
      for (int k = 0; k < 8; k++) crc = (crc >> 1) ^ (32'hEDB8_8320 & (32'h0 - (crc & 32'h1)));
    end
    return ~crc;
  endfunction

  // CRC32 of n bytes of the programs' linear congruential sequence from seed (seu_test.h).
  static function word_t lcg_crc(word_t seed, int unsigned n);
    byte unsigned b[$];
    for (int unsigned i = 0; i < n; i++) begin
      seed = seed * 32'd1664525 + 32'd1013904223;
      b.push_back(seed[31:24]);
    end
    return crc32(b);
  endfunction

  // The programs of run 1 (load_files() of the base run() reads them before body()).
  virtual function void configure();
    cc_prog   = "seu_cc";
    cmp_prog  = "seu_crc";
    cmp_entry = CmpEntryExt;
    hart_mask = SeuHarts;
    for (int unsigned u = 0; u < SupNumUpsets; u++) begin
      if (!sup_landed(u)) continue;
      if (landed == 0) first_landed = u;
      landed++;
    end
  endfunction

  // The upsets of one run, each at its cycle after base (in cycles of the probes' count), then
  // the voter ports: each upset's unit gives exactly one event within VoterWindow cycles of the
  // last upset, with its source and the corrected severity (each unit has its own port, so the
  // upsets need not wait for each other's events). With serviced (run 1, the firmware's
  // handler running) the voters' bank must hold no valid record at each upset.
  task upsets(longint unsigned base, longint unsigned at[SupNumUpsets], bit serviced);
    for (int unsigned u = 0; u < SupNumUpsets; u++) begin
      if (!sup_landed(u)) continue;
      while (sup_probe_cycle < base + at[u]) env.wait_cycles(1);
      if (serviced && sup_voter_valid())
        fail("record", $sformatf(
             "%s: the voters' bank holds a valid record at the upset (cycle %0d): %s",
             UpName[u],
             sup_probe_cycle,
             "the firmware's handler has not taken the previous one"
             ));
      sup_req = u;
      wait (sup_req < 0);
      idscp_report::info(name, $sformatf(
                         "upset of one copy of the %s (bit %0d) at cycle %0d",
                         UpName[u],
                         SupUpBit[u],
                         sup_probe_cycle
                         ));
    end
    env.wait_cycles(VoterWindow);
    for (int unsigned u = 0; u < SupNumUpsets; u++) begin
      int unsigned p = UpPort[u];
      int unsigned n = sup_port_events[p];
      if (!sup_landed(u)) continue;
      if (n != 1) begin
        fail("voter", $sformatf("%s: %0d voter events", UpName[u], n));
      end else if (int'(sup_port_last[p].src) != UpSrc[u] ||
                   sup_port_last[p].sev != idscp_pkg::SEV_CORRECTED) begin
        fail("voter", $sformatf(
             "%s: voter event of source %0d, severity %0d (expected source %0d, corrected)",
             UpName[u],
             sup_port_last[p].src,
             sup_port_last[p].sev,
             UpSrc[u]
             ));
      end
    end
  endtask

  // The upset whose voter event reached the EMU first (the one an empty record takes).
  function int unsigned first_event();
    int unsigned first = first_landed;
    for (int unsigned u = 0; u < SupNumUpsets; u++) begin
      if (sup_landed(
              u
          ) && sup_port_events[UpPort[u]] != 0 &&
              sup_port_first[UpPort[u]] < sup_port_first[UpPort[first]])
        first = u;
    end
    return first;
  endfunction

  // Events at the EMU's ports over the run: one per upset on the voter ports, none elsewhere.
  function void check_events(string run);
    int unsigned voter = 0;
    foreach (SupVoterPort[i]) voter += sup_port_events[SupVoterPort[i]];
    if (voter != landed)
      fail("voter", $sformatf("%s: %0d voter events for %0d upsets", run, voter, landed));
    for (int unsigned p = 0; p < idscp_pkg::NumErrPorts; p++) begin
      bit is_voter = 1'b0;
      foreach (SupVoterPort[i]) is_voter |= (SupVoterPort[i] == p);
      if (is_voter) continue;
      if (sup_port_events[p] != 0)
        fail("record", $sformatf("%s: %0d events on EMU port %0d", run, sup_port_events[p], p));
    end
  endfunction

  task read_ok(word_t addr, output word_t v);
    idscp_axi_pkg::axi_resp_e resp;
    env.host.read32(addr, v, resp);
    if (resp != idscp_axi_pkg::AXI_RESP_OKAY)
      fail("record", $sformatf("subordinate read of 0x%08h answered %0d", addr, resp));
  endtask

  // The voter bank's corrected counter: one per upset.
  task check_counter(string run);
    word_t v;
    read_ok(EmuBase + EmuBankStride * VoterBank + EmuCeCount, v);
    if (v[15:0] != landed)
      fail("record", $sformatf(
           "%s: B_CE_COUNT[%0d] = %0d for %0d upsets", run, VoterBank, v[15:0], landed));
  endtask

  // Run 1: the firmware read one record per upset with the upsets' sources.
  task check_run1();
    word_t log[8];
    word_t v;
    word_t sources = '0;
    for (int unsigned i = 0; i < 8; i++) read_ok(SeuLogBase + 4 * i, log[i]);
    for (int unsigned u = 0; u < SupNumUpsets; u++) if (sup_landed(u)) sources |= 1 << UpSrc[u];
    if (log[LogCcCrc] != lcg_crc(SeuCcSeed, SeuCcBytes))
      fail("result", $sformatf("control core's CRC32 0x%08h", log[LogCcCrc]));
    if (log[LogRestarts] != 0 || log[LogGaveUp] != 0)
      fail("result", $sformatf(
           "%0d watchdog restarts, harts abandoned 0x%0h", log[LogRestarts], log[LogGaveUp]));
    for (int unsigned h = 1; h < MaxHarts; h++) begin
      if (!SeuHarts[h]) continue;
      read_ok(AuxBase + 4 * h, v);
      if (v != lcg_crc(SeuCmpSeed + h * SeuCmpStep, SeuCmpBytes))
        fail("result", $sformatf("hart %0d buffer CRC32 0x%08h", h, v));
    end
    if (log[LogEmuRecords] != landed || log[LogEmuSources] != sources || log[LogOverflows] != 0)
      fail("record", $sformatf(
           "run 1: the firmware read %0d records, sources 0x%0h, %0d with overflow; %s 0x%0h",
           log[LogEmuRecords],
           log[LogEmuSources],
           log[LogOverflows],
           $sformatf(
               "expected %0d, sources", landed
           ),
           sources
           ));
    check_counter("run 1");
  endtask

  // Run 2: the voter bank's record and counter, read through the AXI subordinate.
  task check_run2();
    word_t st;
    word_t summary;
    read_ok(EmuBase + EmuBankStride * VoterBank, st);
    read_ok(EmuSummary, summary);
    if (landed == 0) begin
      if (st[0] || summary[7:0] != 0)
        fail("record", $sformatf(
             "run 2: B_STATUS[%0d] 0x%08h, SUMMARY 0x%08h without an upset", VoterBank, st, summary
             ));
    end else if (!st[0] || st[2:1] != 2'd0 || st[7:3] != UpSrc[first_event()] ||
                 st[11] != (landed > 1) || summary[7:0] != (8'h1 << VoterBank)) begin
      fail("record", $sformatf(
           "run 2: B_STATUS[%0d] 0x%08h, SUMMARY 0x%08h; %s %0d, overflow %0d",
           VoterBank,
           st,
           summary,
           "expected valid, corrected, source",
           UpSrc[first_event()],
           landed > 1
           ));
    end
    check_counter("run 2");
  endtask

  task one_run(int unsigned run, string cc, string cmp, word_t entry, int unsigned harts);
    bit all_in;
    idscp_report::info(name, $sformatf("run %0d: firmware %s, compute %s", run, cc, cmp));
    cc_prog   = cc;
    cmp_prog  = cmp;
    cmp_entry = entry;
    hart_mask = harts;
    load_files();
    sup_probe_clear();
    reset_and_boot();
    max_cycles = env.cycle() + RunCycles;
    fork
      begin
        if (run == 1) begin
          while (!sup_run_seen && env.cycle() < max_cycles) env.wait_cycles(1);
          if (!sup_run_seen) begin
            fail("result", "run 1: no RC_RUN write started the compute harts");
          end else begin
            idscp_report::info(name, $sformatf("run 1: RC_RUN write at cycle %0d", sup_run_cycle));
            upsets(sup_run_cycle, Run1At, 1'b1);
          end
        end else begin
          while (!sup_cfg_seen && env.cycle() < max_cycles) env.wait_cycles(1);
          if (!sup_cfg_seen) fail("result", "run 2: no CONFIG write reached the context queue");
          else upsets(sup_cfg_cycle, Run2At, 1'b0);
        end
      end
      wait_verdicts(all_in);
    join
    check_results();
    check_events($sformatf("run %0d", run));
  endtask

  virtual task body();
    one_run(1, "seu_cc", "seu_crc", CmpEntryExt, SeuHarts);
    check_run1();
    env.final_check();
    one_run(2, "cc_ctq_p0", "ctq_cmp_p0", CtqEntryPc, CtqHarts);
    check_run2();
    for (int unsigned u = 0; u < SupNumUpsets; u++) begin
      if (!sup_landed(u))
        fail("waiting", $sformatf(
             "the upset of the %s waits for the triplication of %s (SUP_UPSET_* of the probes)",
             UpName[u],
             UpUnit[u]
             ));
    end
  endtask

endclass
