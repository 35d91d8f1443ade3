// idscp_top_axi_xtab_test: the AXI manager's timed-out ID table at the top level (server-main:
// firmware xtab_cc, compute program xtab_cmp on harts 1..4 from the ITCM; bring-up: xtab_cc_2
// and xtab_cmp_2 on harts 1 and 2 from external memory; constants of xtab_test.h). The AXI
// memory agent holds silent ranges: reads to them are accepted and never answered. Each hart
// times out twice per silent round (a D-cache refill and an uncached load; one round in
// server-main, two in bring-up, the second after a restart, so with new IDs): eight IDs fill the
// table; the control core's own load to a silent word is the ninth time-out, which finds the
// table full. The
// firmware checks, with the expected values of doc/units/axi.rst (Response timeout, Errors,
// XTAB): XTAB 8 entries and full; after the ninth time-out the fatal EMU record with the control
// core's ID (cause 5) and the address, XTAB one held slot; the restarted harts (new epoch, new
// IDs) complete their work in the cacheable segment; after the testbench has reset the silent
// paths (marker, go word) the retire command empties the table and a load with the retired ID is
// served. This class resets the silent paths on the firmware's request and checks: the
// verdicts and result words; the firmware's end marker; nine transactions to silent ranges;
// err_fatal_o rising once, after the table was full; the XTAB values the firmware reported.
class idscp_top_axi_xtab_test extends idscp_top_sys_test;

  // xtab_test.h
  localparam word_t PhaseFull = 32'hA2;
  localparam word_t PhaseRetireReq = 32'hA4;
  localparam word_t PhaseEnd = 32'hAF;
  localparam int unsigned AuxFull = 5;
  localparam int unsigned AuxHeld = 6;
  localparam int unsigned AuxGo = 7;
  localparam word_t GoMagic = 32'h7AB1_E5E7;
  localparam int unsigned WorkWords = 64;
  localparam int unsigned NumSilent = 9;
  localparam int unsigned PollGap = 100;
  localparam int unsigned MaxPolls = 6000;
  // XTAB fields (doc/units/axi.rst, Segment-table register block).
  localparam word_t XtabFullValue = 32'h0000_0108;  // 8 entries, full
  localparam word_t XtabHeldValue = 32'h0001_0108;  // 8 entries, full, one held slot

  int unsigned fatal_rises;
  word_t fatal_phase;
  bit mon_stop;

  function new(string name, idscp_top_env env);
    super.new(name, env);
  endfunction

  virtual function void configure();
    int unsigned n = env.cfg.num_cmp_harts;
    if (n != 2 && n != 4) idscp_report::fatal(name, $sformatf("no programs for %0d harts", n));
    cc_prog = (n == 4) ? "xtab_cc" : "xtab_cc_2";
    cmp_prog = (n == 4) ? "xtab_cmp" : "xtab_cmp_2";
    cmp_entry = (n == 4) ? CmpEntryTcm : CmpEntryExt;
    hart_mask = ((1 << n) - 1) << 1;
    max_cycles = 800000;
    for (int unsigned h = 1; h <= n; h++) begin
      env.axi_mem.add_silent(40'h00_8008_0000 + 40'h100 * h, 32);
      env.axi_mem.add_silent(40'h00_9008_0000 + 40'h100 * h, 8);
    end
    env.axi_mem.add_silent(40'h00_9008_1000, 8);
  endfunction

  virtual function word_t expected_result(int unsigned h);
    return 32'h5A00_0000 | (word_t'(h) << 16) | word_t'(WorkWords);
  endfunction

  // err_fatal_o rises, with the firmware's phase at the rise.
  task watch_fatal();
    logic prev;
    prev = 1'b0;
    while (!mon_stop) begin
      env.wait_cycles(1);
      if (env.sys.err_fatal === 1'b1 && prev !== 1'b1) begin
        fatal_rises++;
        fatal_phase = '0;
      end
      prev = env.sys.err_fatal;
    end
  endtask

  // A mailbox word written by the testbench through the AXI subordinate: the model memory and
  // the scoreboard's history of the word take the value first, so that the control core's loads
  // of the word match before and after the write lands.
  task host_mbox_write(word_t addr, word_t v);
    word_t wa;
    word_t q[$];
    idscp_axi_pkg::axi_resp_e resp;
    wa = {addr[31:2], 2'b00};
    for (int i = 0; i < 4; i++) env.mem.write8(wa + i, v[8*i+:8]);
    if (env.sb.mbox_hist.exists(wa)) q = env.sb.mbox_hist[wa];
    q.push_back(v);
    env.sb.mbox_hist[wa] = q;
    env.host.write32(wa, v, resp);
    void'(idscp_report::check(
        resp == idscp_axi_pkg::AXI_RESP_OKAY,
        name,
        $sformatf(
            "subordinate write of the mailbox word 0x%08h answered %0d", wa, resp)
    ));
  endtask

  // The SoC resets the path to the silent subordinates when the firmware asks.
  task reset_silent_paths();
    word_t phase;
    idscp_axi_pkg::axi_resp_e resp;
    phase = '0;
    for (int unsigned n = 0; n < MaxPolls && phase != PhaseRetireReq; n++) begin
      env.wait_cycles(PollGap);
      read_word(MarkBase, phase);
      if (phase == PhaseFull && fatal_phase == '0) fatal_phase = phase;
      if (env.sb.cc_status_seen) break;
    end
    if (phase != PhaseRetireReq) return;
    idscp_report::info(
        name, $sformatf(
        "%0d silent transactions held; the paths are reset", env.axi_mem.silent_held()));
    env.axi_mem.drop_silent();
    host_mbox_write(AuxBase + 4 * AuxGo, GoMagic);
  endtask

  virtual task body();
    bit all_in;
    word_t v;
    fatal_rises = 0;
    fatal_phase = '0;
    mon_stop = 1'b0;
    reset_and_boot();
    fork
      watch_fatal();
      reset_silent_paths();
    join_none
    wait_verdicts(all_in);
    mon_stop = 1'b1;
    check_results();
    read_word(MarkBase, v);
    void'(idscp_report::check(
        v == PhaseEnd, name, $sformatf("firmware stopped in phase 0x%0h", v)
    ));
    read_word(AuxBase + 4 * AuxFull, v);
    void'(idscp_report::check(
        v == XtabFullValue,
        name,
        $sformatf(
            "XTAB with the table full 0x%08h, expected 0x%08h", v, XtabFullValue)
    ));
    read_word(AuxBase + 4 * AuxHeld, v);
    void'(idscp_report::check(
        v == XtabHeldValue,
        name,
        $sformatf(
            "XTAB after the ninth time-out 0x%08h, expected 0x%08h", v, XtabHeldValue)
    ));
    print_figure("transactions to silent subordinates", env.axi_mem.num_silent, "transactions");
    void'(idscp_report::check(
        env.axi_mem.num_silent == NumSilent,
        name,
        $sformatf(
            "%0d transactions to silent ranges, expected %0d", env.axi_mem.num_silent, NumSilent)
    ));
    void'(idscp_report::check(
        fatal_rises == 1,
        name,
        $sformatf(
            "err_fatal_o rose %0d times, expected once (time-out with the table full)", fatal_rises)
    ));
  endtask

endclass
