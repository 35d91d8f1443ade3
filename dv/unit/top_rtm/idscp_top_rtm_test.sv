// idscp_top_rtm_test: base test of the redundant-thread tests (top_rtm_*, server-main with
// Cfg.rtm). The control-core firmware cc_rtm starts compute harts 1..4 on a compute program (by
// default rtm_work_p1: pair (1,2) as thread 1, harts 3 and 4 alone) and performs the
// private-segment writes and reads that the test asks for through the command words of
// rcv_test.h (RTM_CTRL before the start, RTM_STATUS, injections); its start restarts the harts of
// every pair in the mode together, then sets RUN. A pair in redundant-thread mode is one thread:
// both harts run the thread's program from the same context, and the trailing hart reads the
// leading hart's id from mhartid (recovery unit chapter, Redundant-thread mode).
// Expected values: the leading hart and every hart alone against the reference model and the
// Spike log of its thread; the trailing hart's records against the leading hart's records and the
// same Spike log (idscp_top_rtm_sb); the thread's results in memory against values computed here
// from the program's specification (rtm_work.c): the CRC32 of each thread's buffer (IEEE 802.3,
// reflected 0xEDB8_8320), its output words and their CRC32.
// Flow (stimulus()): RTM_CTRL, the start, the test's stimulus (during_run()), the end of every
// thread, RTM_STATUS of both pairs at rest (check_status_end()), the end of the commands; then
// the verdicts and the checks: the firmware's verdict; per thread its result, done word, buffer
// CRC32, output words in external memory and RTM_OUTCRC; per hart its tohost (check_threads());
// every store of a thread to its external data reached the AXI manager once: the AXI writes
// there are, per doubleword and in order, the leading hart's (or the lone hart's) kept stores,
// with their byte enables and data, and no other write reaches that data (check_stores()); the
// mismatch and recovery events (check_events()); the test's own checks (check_end()).
// A configuration without the mode fails the test (check rtm_built): nothing it checks exists
// there.
class idscp_top_rtm_test extends idscp_top_rcv_test;

  // rtm_test.h
  localparam word_t RtmSeed = 32'h2468_ACE1;
  localparam word_t RtmSeedStep = 32'h9E37_79B9;
  localparam word_t RtmMix = 32'h9E37_79B9;
  localparam int unsigned RtmBufBytes = 256;
  localparam int unsigned RtmOutWords = 64;
  localparam word_t RtmExtBase = 32'h8002_0000;
  localparam word_t RtmExtStride = 32'h1000;
  localparam word_t RtmExtBytes = 32'h800;
  localparam word_t RtmTableOfs = 32'h000;
  localparam word_t RtmBufOfs = 32'h400;
  localparam word_t RtmOutOfs = 32'h500;
  localparam word_t RtmResultsOfs = 32'h600;
  localparam word_t RtmInDtcmBase = 32'h0010_2000;
  localparam word_t RtmOutCrc = MboxBase + 32'h40;  // + 4 * thread
  localparam word_t RtmMmRecords = MboxBase + 32'h90;
  localparam word_t RtmMmLastStatus = MboxBase + 32'h94;
  localparam word_t RtmMmLastAddr = MboxBase + 32'h98;
  localparam word_t RtmMmLastSyndrome = MboxBase + 32'h9C;
  localparam word_t OpWriteCheck = 32'h05;
  localparam word_t OpRun = 32'h06;
  // Register block of the mode (recovery window of the compute-core register block).
  localparam word_t RtmCtrl = RcvRegBase + 32'h00C;
  localparam word_t RtmStatusBase = RcvRegBase + 32'h010;  // + 4 * pair
  localparam int unsigned NumPairs = 2;
  localparam word_t TrigMismatch = 32'd2;

  idscp_top_rtm_sb rtm_sb;
  int unsigned passes = 8;
  bit buf_in_dtcm = 1'b0;
  word_t rtm_pairs = 32'h1;  // bit p: pair p (harts 2p + 1 and 2p + 2) in redundant-thread mode
  word_t expected_kinds[$];  // kinds of the mismatch events of pair 0, in order
  // Cycles [free_lo, free_hi] in which a pair is out of step (a test's restart of one hart of a
  // pair alone; free_hi 0: none): the chapter leaves its results undefined, so its mismatch
  // events there are not in expected_kinds (each is still a corrected event of a trailing hart,
  // and counted by RTM_STATUS).
  longint unsigned free_lo = 0;
  longint unsigned free_hi = 0;
  word_t pairs_at_start = '0;  // rtm_pairs at the release (a test may end the mode later)
  bit check_outputs = 1'b1;  // the thread's buffer is the program's own (not rewritten)
  bit pair_spike = 1'b1;  // the trailing harts compared with their thread's Spike log
  // Kept records of the harts that run alone (for check_stores_once).
  idscp_top_retire_item kept_lone[MaxHarts][$];

  function new(string name, idscp_top_env env);
    super.new(name, env);
    rtm_sb = new("retire_sb", env.mem, env.cov);
    rcv_sb = rtm_sb;
    sys_sb = rtm_sb;
    env.sb = rtm_sb;
    env.axi_sb.retire_sb = rtm_sb;
  endfunction

  virtual function void configure();
    super.configure();
    cc_prog   = "cc_rtm_p1";
    cmp_prog  = "rtm_work_p1";
    hart_mask = RcvHartMask;
    check_crc = 1'b0;
  endfunction

  // ------------------------------------------------------------------ pairs and threads
  static function int unsigned lead_hart(int unsigned p);
    return 2 * p + 1;
  endfunction

  function bit pair_on(int unsigned p);
    return rtm_pairs[p];
  endfunction

  // Hart h is the trailing hart of a pair in the mode (now, or at the release).
  function bit trailing(int unsigned h);
    return h >= 2 && h % 2 == 0 && rtm_pairs[(h-2)/2];
  endfunction

  function bit was_trailing(int unsigned h);
    return h >= 2 && h % 2 == 0 && pairs_at_start[(h-2)/2];
  endfunction

  function bit was_paired(int unsigned h);
    return h >= 1 && pairs_at_start[(h-1)/2];
  endfunction

  // Thread of hart h (its own id, or its pair's leading hart).
  function int unsigned thread_of(int unsigned h);
    return trailing(h) ? h - 1 : h;
  endfunction

  function bit is_thread(int unsigned t);
    return hart_mask[t] && !trailing(t);
  endfunction

  // Spike logs: one per thread; the trailing hart of a pair has none of its own (the scoreboard
  // compares it with its thread's log, when pair_spike is set).
  virtual task load_files();
    cc_img  = new({"build/sw/", cc_prog, ".hex"});
    cmp_img = new({"build/sw/", cmp_prog, ".hex"});
    if (!cc_img.load() || !cmp_img.load()) idscp_report::fatal(name, "program images missing");
    foreach (spike_logs[h]) spike_logs[h] = null;
    spike_log = null;
    if (use_spike) begin
      for (int unsigned h = 1; h < MaxHarts; h++) begin
        if (!is_thread(h)) continue;
        spike_logs[h] = new(spike_log_path(cmp_prog), h);
        if (!spike_logs[h].load())
          idscp_report::fatal(name, "Spike commit log missing or unreadable");
      end
      spike_log = spike_logs[1];
    end
  endtask

  virtual task before_release();
    pairs_at_start = rtm_pairs;
    for (int unsigned p = 0; p < NumPairs; p++) begin
      idscp_spike_log log = null;
      int unsigned l = lead_hart(p);
      if (!pair_on(p) || !hart_mask[l] || !hart_mask[l+1]) continue;
      if (use_spike && pair_spike) begin
        log = new(spike_log_path(cmp_prog), l);
        if (!log.load()) idscp_report::fatal(name, "Spike commit log missing or unreadable");
      end
      rtm_sb.set_pair(l, l + 1, log);
    end
  endtask

  // ------------------------------------------------------------------ expected values
  // Input buffer of thread t as rtm_work.c generates it.
  static function void ref_buffer(int unsigned t, output byte unsigned b[RtmBufBytes]);
    word_t seed = RtmSeed + word_t'(t) * RtmSeedStep;
    for (int unsigned i = 0; i < RtmBufBytes; i++) begin
      seed = seed * 32'd1664525 + 32'd1013904223;
      b[i] = seed[31:24];
    end
  endfunction

  // CRC32 (reflected, bitwise) of n bytes.
  static function word_t crc32_bytes(byte unsigned b[$]);
    word_t crc = 32'hFFFF_FFFF;
    foreach (b[i]) begin
      crc = crc ^ {24'h0, b[i]};
      for (int k = 0; k < 8; k++) crc = (crc >> 1) ^ (crc[0] ? Crc32Poly : 32'h0);
    end
    return ~crc;
  endfunction

  static function word_t ref_buf_crc(int unsigned t);
    byte unsigned b[RtmBufBytes];
    byte unsigned q[$];
    ref_buffer(t, b);
    foreach (b[i]) q.push_back(b[i]);
    return crc32_bytes(q);
  endfunction

  // Output word i after pass `pass` with buffer CRC c (rtm_work.c, store_pass()).
  static function word_t ref_out_word(word_t c, int unsigned i, int unsigned pass);
    word_t v = c ^ (word_t'(i) * RtmMix) ^ (word_t'(pass) << 24);
    if (i % 4 == 3) return {v[31:8], v[15:8]};
    return v;
  endfunction

  static function word_t thread_base(int unsigned t);
    return RtmExtBase + RtmExtStride * (t - 1);
  endfunction

  // Expected buffer CRC of thread t's last pass (a test whose buffer another master rewrites
  // computes it from the values that the thread read).
  virtual function word_t expected_crc(int unsigned t);
    return ref_buf_crc(t);
  endfunction

  function word_t ext_word(word_t a);
    word_t v;
    for (int k = 0; k < 4; k++) v[8*k+:8] = env.axi_mem.read_byte({8'h00, a + word_t'(k)});
    return v;
  endfunction

  // Verdicts and results per thread; tohost per started hart.
  task check_threads();
    word_t v;
    void'(idscp_report::check(
        env.sb.cc_status_value == CcPass,
        name,
        $sformatf(
            "control-core verdict 0x%0h (1 = pass)", env.sb.cc_status_value)
    ));
    for (int unsigned h = 1; h < MaxHarts; h++) begin
      if (!hart_mask[h]) continue;
      void'(idscp_report::check(
          env.sb.tohost_value[h] == 32'h1,
          name,
          $sformatf(
              "hart %0d tohost 0x%0h (1 = pass)", h, env.sb.tohost_value[h])
      ));
    end
    for (int unsigned t = 1; t < MaxHarts; t++) begin
      word_t c;
      byte unsigned outb[$];
      int unsigned bad = 0;
      if (!is_thread(t)) continue;
      c = expected_crc(t);
      read_word(MboxResult + 4 * t, v);
      void'(idscp_report::check(
          v == Crc32Check, name, $sformatf("thread %0d result word 0x%08h", t, v)
      ));
      read_word(MboxDone + 4 * t, v);
      void'(idscp_report::check(
          v == DoneMagic, name, $sformatf("thread %0d done word 0x%08h", t, v)
      ));
      read_word(AuxBase + 4 * t, v);
      void'(idscp_report::check(
          v == c, name, $sformatf("thread %0d buffer CRC32 0x%08h, expected 0x%08h", t, v, c)
      ));
      if (!check_outputs) continue;
      for (int unsigned i = 0; i < RtmOutWords; i++) begin
        word_t e = ref_out_word(c, i, passes - 1);
        word_t a = thread_base(t) + RtmOutOfs + 4 * i;
        v = ext_word(a);
        for (int k = 0; k < 4; k++) outb.push_back(e[8*k+:8]);
        if (v != e && bad++ < 3)
          idscp_report::error(
              name, $sformatf(
              "thread %0d output word %0d at 0x%08h: 0x%08h, expected 0x%08h", t, i, a, v, e));
      end
      void'(idscp_report::check(
          bad == 0, name, $sformatf("thread %0d: %0d output words wrong", t, bad)
      ));
      read_word(RtmOutCrc + 4 * t, v);
      void'(idscp_report::check(
          v == crc32_bytes(
              outb
          ),
          name,
          $sformatf(
              "thread %0d output CRC32 0x%08h, expected 0x%08h", t, v, crc32_bytes(outb))
      ));
    end
  endtask

  // One write of a doubleword: byte enables and data (lane-aligned).
  typedef struct {
    logic [7:0]  strb;
    logic [63:0] data;
  } wr_t;

  // External data of thread t whose stores check_stores_once() follows.
  virtual function void store_range(int unsigned t, output word_t lo, output word_t hi);
    lo = thread_base(t);
    hi = lo + RtmExtBytes;
  endfunction

  // Every store of thread t into its external data reached the AXI manager once: the writes to
  // the thread's data, per doubleword in order, are the kept stores of the thread's leading (or
  // lone) hart there, with the same byte enables and data.
  function void check_stores_once(int unsigned t);
    wr_t exp[word_t][$];
    wr_t act[word_t][$];
    int unsigned n_exp = 0;
    int unsigned n_act = 0;
    int unsigned bad = 0;
    word_t lo;
    word_t hi;
    idscp_top_retire_item recs[$];
    store_range(t, lo, hi);
    if (rtm_sb.trail_of[t] != 0) recs = rtm_sb.kept[t];
    else recs = kept_lone[t];
    foreach (recs[i]) begin
      idscp_pkg::retire_t r = recs[i].r;
      wr_t w;
      word_t dw;
      if (r.trap || !r.mem_valid || !r.mem_write || r.mem_addr < lo || r.mem_addr >= hi) continue;
      dw = {r.mem_addr[31:3], 3'b000};
      w.strb = '0;
      w.data = '0;
      for (int k = 0; k < 4; k++) begin
        if (!r.mem_be[k]) continue;
        w.strb[r.mem_addr[2:0]+k] = 1'b1;
        w.data[8*(r.mem_addr[2:0]+k)+:8] = r.mem_wdata[8*k+:8];
      end
      exp[dw].push_back(w);
      n_exp++;
    end
    foreach (env.axi_sb.writes[i]) begin
      idscp_axim_txn x = env.axi_sb.writes[i];
      word_t dw = {x.addr[31:3], 3'b000};
      wr_t w;
      if (x.addr[39:32] != 0 || dw < lo || dw >= hi) continue;
      w.strb = x.strb.size() != 0 ? x.strb[0] : '0;
      w.data = x.data.size() != 0 ? x.data[0] : '0;
      act[dw].push_back(w);
      n_act++;
    end
    foreach (exp[dw]) begin
      for (int unsigned k = 0; k < exp[dw].size(); k++) begin
        bit ok = act.exists(dw) && k < act[dw].size();
        logic [63:0] m = '0;
        for (int b = 0; b < 8; b++) if (exp[dw][k].strb[b]) m[8*b+:8] = 8'hFF;
        if (ok)
          ok = act[dw][k].strb == exp[dw][k].strb && (act[dw][k].data & m) == (exp[dw][k].data & m);
        if (!ok && bad++ < 3)
          idscp_report::error(name, $sformatf(
                              "thread %0d doubleword 0x%08h store %0d: %s",
                              t,
                              dw,
                              k,
                              (act.exists(
                                  dw
                              ) && k < act[dw].size()) ? $sformatf(
                                  "AXI write strb 0x%02h data 0x%016h, store strb 0x%02h data %s",
                                  act[dw][k].strb,
                                  act[dw][k].data,
                                  exp[dw][k].strb,
                                  $sformatf(
                                      "0x%016h", exp[dw][k].data
                                  )
                              ) : "no AXI write"
                              ));
      end
    end
    void'(idscp_report::check(
        bad == 0 && n_exp == n_act && n_exp != 0,
        name,
        $sformatf(
            "thread %0d: %0d kept stores to its external data, %0d AXI writes there (%0d wrong)",
            t,
            n_exp,
            n_act,
            bad)
    ));
    $display("thread %0d: %0d stores to its external data, each written once over AXI", t, n_exp);
  endfunction

  // Stores of pair thread t (leading hart t) reach memory only after the trailing hart retired
  // them: the k-th AXI write (AW handshake) to a doubleword of the thread's external data, and
  // the k-th compute-port TCM write to each word of words, comes after the trailing hart's
  // record of the k-th kept store there.
  function void check_release_order(int unsigned t, word_t words[$]);
    longint unsigned trail_ext[word_t][$];
    longint unsigned trail_tcm[word_t][$];
    int unsigned seen[word_t];
    int unsigned early = 0;
    int unsigned n = 0;
    word_t lo;
    word_t hi;
    int unsigned tr = rtm_sb.trail_of[t];
    bit is_word[word_t];
    if (tr == 0) return;
    store_range(t, lo, hi);
    foreach (words[i]) is_word[words[i]] = 1'b1;
    foreach (rtm_sb.kept[tr][i]) begin
      idscp_pkg::retire_t r = rtm_sb.kept[tr][i].r;
      if (r.trap || !r.mem_valid || !r.mem_write) continue;
      if (r.mem_addr >= lo && r.mem_addr < hi)
        trail_ext[{r.mem_addr[31:3], 3'b000}].push_back(rtm_sb.kept[tr][i].cycle);
      if (is_word.exists({r.mem_addr[31:2], 2'b00}))
        trail_tcm[{r.mem_addr[31:2], 2'b00}].push_back(rtm_sb.kept[tr][i].cycle);
    end
    foreach (rcv_axi_writes[i]) begin
      word_t dw = {rcv_axi_writes[i].addr[31:3], 3'b000};
      int unsigned k;
      if (!trail_ext.exists(dw)) continue;
      k = seen.exists(dw) ? seen[dw] : 0;
      seen[dw] = k + 1;
      n++;
      if (k < trail_ext[dw].size() && rcv_axi_writes[i].cycle <= trail_ext[dw][k] && early++ < 3)
        idscp_report::error(name, $sformatf(
                            "AXI write of 0x%08h in cycle %0d, the trailing hart's store in %0d",
                            dw,
                            rcv_axi_writes[i].cycle,
                            trail_ext[dw][k]
                            ));
    end
    seen.delete();
    foreach (rtm_tcm_writes[i]) begin
      word_t wa = {rtm_tcm_writes[i].addr[31:3], 3'b000};
      foreach (words[j]) begin
        int unsigned k;
        if (words[j][31:3] != wa[31:3] || rtm_tcm_writes[i].be[4*words[j][2]+:4] == 0) continue;
        if (!trail_tcm.exists(words[j])) continue;
        k = seen.exists(words[j]) ? seen[words[j]] : 0;
        seen[words[j]] = k + 1;
        n++;
        if (k < trail_tcm[words[j]].size() && rtm_tcm_writes[i].cycle <= trail_tcm[words[j]][k] &&
            early++
            < 3)
          idscp_report::error(name, $sformatf(
                              "TCM write of 0x%08h in cycle %0d, the trailing hart's store in %0d",
                              words[j],
                              rtm_tcm_writes[i].cycle,
                              trail_tcm[words[j]][k]
                              ));
      end
    end
    void'(idscp_report::check(
        early == 0 && n != 0,
        name,
        $sformatf(
            "thread %0d: %0d of %0d writes before the trailing hart retired their store",
            t,
            early,
            n)
    ));
  endfunction

  virtual function void check_stores();
    for (int unsigned t = 1; t < MaxHarts; t++) if (is_thread(t)) check_stores_once(t);
  endfunction

  // A mismatch event offered while a pair was out of step (free_lo, free_hi).
  function bit free_event(rtm_emu_ev_t e);
    return free_hi != 0 && e.cycle >= free_lo && e.cycle <= free_hi;
  endfunction

  // Mismatch events of trailing hart h: the number outside the free window, and in all.
  function void count_mm_events(int unsigned h, output int unsigned fixed, output int unsigned all);
    fixed = 0;
    all   = 0;
    foreach (rtm_emu_events[i]) begin
      if (rtm_emu_events[i].hart != h) continue;
      all++;
      if (!free_event(rtm_emu_events[i])) fixed++;
    end
  endfunction

  // EMU events at the EMU's ports (recovery unit chapter, Rollback of a pair, Events): every
  // mismatch event (source ERR_SRC_RTM, corrected) names the trailing hart of a pair in the mode
  // and carries the kind of expected_kinds in order; each rollback record of a trailing hart has
  // its corrected recovery event (source ERR_SRC_RCV, the hart, addr = the checkpoint PC,
  // syndrome[2:0] = the trigger code), in order; a leading hart reports no recovery event, and a
  // hart alone has none and no rollback; no escalation and no register-file parity stop.
  function void check_events();
    int unsigned k[MaxHarts];
    int unsigned n_fixed = 0;
    int unsigned n_free = 0;
    foreach (k[h]) k[h] = 0;
    foreach (rtm_emu_events[i]) begin
      rtm_emu_ev_t e = rtm_emu_events[i];
      bit fr = free_event(e);
      int unsigned j = n_fixed;
      if (fr) n_free++;
      else n_fixed++;
      void'(idscp_report::check(
          e.sev == idscp_pkg::SEV_CORRECTED && e.hart < MaxHarts && was_trailing(
              e.hart
          ) && (fr || j >= expected_kinds.size() || word_t'(e.syndrome[2:0]) == expected_kinds[j]),
          name,
          $sformatf(
              "mismatch event %0d (cycle %0d): severity %0d hart %0d addr 0x%08h kind %0d%s",
              i,
              e.cycle,
              e.sev,
              e.hart,
              e.addr,
              e.syndrome[2:0],
              fr ? " (pair out of step)" : (j < expected_kinds.size()) ? $sformatf(
                  ", expected kind %0d", expected_kinds[j]
              ) : "")
      ));
    end
    void'(idscp_report::check(
        n_fixed == expected_kinds.size(),
        name,
        $sformatf(
            "%0d mismatch events (source ERR_SRC_RTM), expected %0d (and %0d while out of step)",
            n_fixed,
            expected_kinds.size(),
            n_free)
    ));
    foreach (rcv_emu_events[i]) begin
      rcv_emu_ev_t e = rcv_emu_events[i];
      int unsigned h = e.hart;
      if (e.src != idscp_pkg::ERR_SRC_RCV || e.sev != idscp_pkg::SEV_CORRECTED) continue;
      if (h >= MaxHarts || !was_trailing(h) || k[h] >= env.sb.rb_log[h].size()) begin
        idscp_report::error(name, $sformatf(
                            "corrected recovery event of hart %0d at cycle %0d (addr 0x%08h): %s",
                            h,
                            e.cycle,
                            e.addr,
                            "not a rollback record of a trailing hart"
                            ));
        continue;
      end
      void'(idscp_report::check(
          e.addr == env.sb.rb_log[h][k[h]].pc &&
              word_t'(e.syndrome[2:0]) == env.sb.rb_log[h][k[h]].cause,
          name,
          $sformatf(
              "hart %0d rollback %0d: event addr 0x%08h syn 0x%0h, record 0x%08h cause %0d",
              h,
              k[h],
              e.addr,
              e.syndrome,
              env.sb.rb_log[h][k[h]].pc,
              env.sb.rb_log[h][k[h]].cause)
      ));
      k[h]++;
    end
    for (int unsigned h = 1; h < MaxHarts; h++) begin
      if (!hart_mask[h]) continue;
      if (was_trailing(h)) begin
        void'(idscp_report::check(
            k[h] == env.sb.rb_log[h].size(),
            name,
            $sformatf(
                "hart %0d: %0d rollback records, %0d corrected recovery events",
                h,
                env.sb.rb_log[h].size(),
                k[h])
        ));
      end else if (!was_paired(h)) begin
        void'(idscp_report::check(
            env.sb.rb_log[h].size() == 0,
            name,
            $sformatf(
                "hart %0d (alone): %0d rollback records", h, env.sb.rb_log[h].size())
        ));
      end
    end
    void'(idscp_report::check(
        rcv_count_events(
            idscp_pkg::ERR_SRC_RCV, idscp_pkg::SEV_UNCORRECTED, 0
        ) == 0,
        name,
        $sformatf(
            "%0d escalation events",
            rcv_count_events(
                idscp_pkg::ERR_SRC_RCV, idscp_pkg::SEV_UNCORRECTED, 0
            ))
    ));
    void'(idscp_report::check(
        rcv_count_events(
            idscp_pkg::ERR_SRC_CMP_RF, idscp_pkg::SEV_UNCORRECTED, 0
        ) == 0,
        name,
        "a register-file parity stop event"
    ));
  endfunction

  // RTM_STATUS[p] fields (recovery unit chapter, Redundant-thread registers).
  static function int unsigned st_count(word_t v);
    return v[7:0];
  endfunction
  static function int unsigned st_kind(word_t v);
    return v[10:8];
  endfunction
  static function int unsigned st_lvq(word_t v);
    return v[18:12];
  endfunction
  static function int unsigned st_scq(word_t v);
    return v[23:19];
  endfunction
  static function int unsigned st_lag(word_t v);
    return v[31:24];
  endfunction

  // RTM_STATUS of every pair after the run: the pair's bit, the mismatch count and last kind the
  // test expects (pair 0: expected_kinds and the events while out of step; another pair none),
  // and at rest: no lag, empty queues.
  task check_status_end();
    for (int unsigned p = 0; p < NumPairs; p++) begin
      word_t v;
      int unsigned n_fixed;
      int unsigned n_all;
      int unsigned n;
      int unsigned kind = 0;
      int unsigned j = 0;
      count_mm_events(2 * p + 2, n_fixed, n_all);
      n = (p == 0) ? expected_kinds.size() + (n_all - n_fixed) : 0;
      // The last kind: the expected kind of the pair's last event (its own while out of step).
      if (p == 0) begin
        foreach (rtm_emu_events[i]) begin
          if (rtm_emu_events[i].hart != 2) continue;
          if (free_event(rtm_emu_events[i])) begin
            kind = rtm_emu_events[i].syndrome[2:0];
          end else begin
            if (j < expected_kinds.size()) kind = expected_kinds[j];
            j++;
          end
        end
        if (j < expected_kinds.size()) kind = expected_kinds[$];
      end
      read_rtm_status(p, v);
      $display("pair %0d: RTM_STATUS 0x%08h (%0d mismatches, last kind %0d, bit %0d, %s", p, v,
               st_count(v), st_kind(v), v[11], $sformatf("LVQ %0d, SCQ %0d, lag %0d)", st_lvq(v),
                                                         st_scq(v), st_lag(v)));
      void'(idscp_report::check(
          v[11] == rtm_pairs[p] && st_count(
              v
          ) == n && st_kind(
              v
          ) == kind && st_lvq(
              v
          ) == 0 && st_scq(
              v
          ) == 0 && st_lag(
              v
          ) == 0,
          name,
          $sformatf(
              "pair %0d RTM_STATUS 0x%08h: expected bit %0d, %0d mismatches, kind %0d, at rest",
              p,
              v,
              rtm_pairs[p],
              n,
              kind)
      ));
    end
  endtask

  // ------------------------------------------------------------------ firmware commands
  // A private-segment write of the control core and its error response (INTC BUSERR bit 0 after
  // a FENCE): returns 1 when the store was answered with an error.
  task priv_write_check(word_t addr, word_t data, output bit err);
    word_t v;
    command(OpWriteCheck, addr, data);
    read_word(RcvReply, v);
    err = v[0];
  endtask

  task set_run(word_t mask);
    command(OpRun, 0, mask);
  endtask

  task read_rtm_status(int unsigned p, output word_t v);
    priv_read(RtmStatusBase + 4 * p, v);
  endtask

  task set_rtm_ctrl(word_t v);
    priv_write(RtmCtrl, v);
  endtask

  // Two-bit injection into the next register write of compute hart h (bits a and b of the
  // codeword: the word parity stays right, so only the pair's checks can see the upset).
  task inject2(int unsigned h, int unsigned a, int unsigned b);
    word_t v = 32'h1 | (32'h1 << idscp_regmap_pkg::INJ_TWO) |
        (word_t'(a) << idscp_regmap_pkg::INJ_BIT_A_LO) |
        (word_t'(b) << idscp_regmap_pkg::INJ_BIT_B_LO);
    priv_write(InjBase + 4 * (idscp_pkg::InjCmpRfBase + h - 1), v);
  endtask

  // ------------------------------------------------------------------ flow
  // Every started hart has stored its tohost (the pair's threads have ended).
  function bit harts_done();
    for (int unsigned h = 1; h < MaxHarts; h++)
    if (hart_mask[h] && !env.sb.tohost_seen[h]) return 0;
    return 1'b1;
  endfunction

  task wait_harts_done();
    while (!harts_done() && env.cycle() < max_cycles) env.wait_cycles(16);
  endtask

  // The run of the base test: the pairs' bits, the start, the end of every thread, RTM_STATUS at
  // rest (after drain_cycles), the end of the commands.
  virtual task stimulus();
    set_rtm_ctrl(rtm_pairs);
    start();
    during_run();
    wait_harts_done();
    env.wait_cycles(drain_cycles);
    check_status_end();
    finish();
  endtask

  // Stimulus of a test while the harts run (between the start and the end of the threads).
  virtual task during_run();
  endtask

  // Hook between the verdicts and the checks (expected values computed from the run).
  virtual function void before_checks();
  endfunction

  virtual task body();
    bit all_in;
    if (!env.cfg.rtm) begin
      idscp_report::error(
          name, {"check rtm_built: the configuration has no redundant-thread mode ", "(Cfg.rtm = 0)"
          });
      return;
    end
    reset_and_boot();
    stimulus();
    wait_verdicts(all_in);
    before_checks();
    check_threads();
    check_stores();
    check_events();
    check_end();
    void'(idscp_report::check(
        cmd_timeouts == 0, name, $sformatf("%0d firmware commands timed out", cmd_timeouts)
    ));
  endtask

  protected task consume_rtm();
    idscp_top_retire_item it;
    forever begin
      int unsigned h;
      env.mon.out_mbx.get(it);
      h = it.r.hart;
      rtm_sb.check(it);
      if (h < MaxHarts && h != 0 && !rtm_sb.in_pair(h)) begin
        if (it.r.rollback === 1'b1) begin
          repeat (it.r.tval) if (kept_lone[h].size() != 0) void'(kept_lone[h].pop_back());
        end else begin
          kept_lone[h].push_back(it);
        end
      end
    end
  endtask

  // Figures (reported, no target): per pair in the mode from the start to the end, the thread's
  // IPC (the leading hart's records, from its first record to the trailing hart's last) and the
  // trailing hart's delay behind it at the end of the run (cycles from the leading hart's last
  // record to the trailing hart's).
  function void print_pair_figures();
    for (int unsigned p = 0; p < NumPairs; p++) begin
      int unsigned l = lead_hart(p);
      longint unsigned c0;
      longint unsigned c1;
      if (!pairs_at_start[p] || !rtm_pairs[p] || env.sb.retired[l] == 0 || env.sb.retired[l+1] == 0)
        continue;
      c0 = env.sb.first_cycle[l];
      c1 = env.sb.last_cycle[l+1];
      if (c1 <= c0) continue;
      $display("pair (%0d,%0d): thread IPC %0.3f (%0d records in %0d cycles), %s", l, l + 1,
               real'(env.sb.retired[l]) / real'(c1 - c0 + 1), env.sb.retired[l], c1 - c0 + 1,
               $sformatf("the trailing hart's last record %0d cycles after the leading hart's",
                         longint'(c1) - longint'(env.sb.last_cycle[l])));
    end
  endfunction

  virtual task run();
    configure();
    load_files();
    rcv_probe_test = this;
    rcv_probe_clear();
    rtm_probe_on = 1'b1;
    rtm_probe_sb = rtm_sb;
    rtm_probe_clear();
    foreach (kept_lone[h]) kept_lone[h].delete();
    fork
      env.axi_mem.run();
      env.host.run();
      env.apb.run();
      env.irq.run();
      env.mon.run();
      env.axi_sb.run();
      consume_rtm();
    join_none
    body();
    print_stats();
    print_rcv_stats();
    print_pair_figures();
    env.final_check();
    rtm_probe_on   = 1'b0;
    rtm_probe_sb   = null;
    rcv_probe_test = null;
  endtask

endclass
