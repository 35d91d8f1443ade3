// idscp_cc_replay_random_test: random programs (idscp_cc_replay_gen) with random single-bit
// errors of the raw TCM word on fetch and load answers, every run compared with Spike record by
// record and with the reference model (neither sees an error: the responders' answers carry the
// corrected word, so a single-bit error must never change a result). Each program runs three
// times: with ideal responders and no error (the timing reference), with ideal responders and
// isolated errors (one read in four, at least RawGap cycles apart, on either port), and with
// random back-pressure, random latency and an error on one read in three (and random interrupts
// in every fourth program). Error kinds: a data bit of the enabled word (fetch: lane 0, lane 1
// or both), a check bit (raw word right, syndrome flag set), and for a data access to the ITCM a
// bit of the other lane (no flag; the core must use only its lane); writes and error answers get
// random raw data. Data in the DTCM or in the ITCM.
//   cost (check cost): in the isolated run each record retires at most MaxReplayCycles cycles
//   later per error granted since the last record before the error than in the reference run,
//   no record is later before the first error, and both runs retire the same pcs;
//   replay counts (check replays): the errors granted per kind and port, the retired loads that
//   read a word with the flag set and the fetch blocks with the flag set whose instructions
//   retired (each compared with Spike); a run of all programs where no flagged word reached a
//   retired load or instruction fails. Plusarg +cc_replay_n=<programs>.
class idscp_cc_replay_random_test extends idscp_cc_spike_test;

  localparam int unsigned MaxReplayCycles = 3;
  localparam int unsigned RawGap = 60;
  localparam int unsigned Items = 250;
  localparam word_t IrqMask = 32'h0003_0800;  // meip and local interrupts 0 and 1
  localparam word_t ItcmData = 32'h0000_8000;

  int unsigned num_programs = 8;
  int unsigned loads_flagged = 0;  // retired loads that read a word with the flag set
  int unsigned loads_other_lane = 0;  // retired ITCM loads with an error in the other lane
  int unsigned fetch_flagged = 0;  // flagged fetch blocks with a retired instruction
  int unsigned flips_total = 0;
  int unsigned worst_cost = 0;
  int unsigned cost_windows = 0;

  function new(idscp_cc_env env);
    super.new("cc_replay_random", env);
  endfunction

  // Retire cycles of the last run, relative to its start.
  function void take_cycles(ref longint unsigned cyc[$], ref word_t pcs[$]);
    cyc.delete();
    pcs.delete();
    foreach (ssb.records[i]) begin
      cyc.push_back(ssb.records[i].cycle - env.sb.start_cycle);
      pcs.push_back(ssb.records[i].rec.pc);
    end
  endfunction

  function void check_cost(string pname, longint unsigned a[$], longint unsigned b[$], word_t pa[$],
                           word_t pb[$]);
    longint unsigned f[$];
    int unsigned fi = 0;
    int unsigned win = 0;
    int unsigned win_k = 0;
    longint base = 0;
    longint d = 0;
    foreach (env.itcm.grants[i])
    if (env.itcm.grants[i].raw_err) f.push_back(env.itcm.grants[i].cycle - env.sb.start_cycle);
    foreach (env.dtcm.grants[i])
    if (env.dtcm.grants[i].raw_err) f.push_back(env.dtcm.grants[i].cycle - env.sb.start_cycle);
    f.sort();
    if (a.size() != b.size()) begin
      error("cost", $sformatf("%s: %0d records without errors, %0d with", pname, a.size(), b.size()
            ));
      return;
    end
    foreach (b[k]) begin
      longint c;
      if (pa[k] != pb[k]) begin
        error("cost", $sformatf(
              "%s: record %0d pc 0x%08h, 0x%08h without errors", pname, k, pb[k], pa[k]));
        return;
      end
      // A window opens at the first record after an error; errors before the same record
      // share it.
      while (fi < f.size() && f[fi] < b[k]) begin
        if (win == 0 || win_k != k) begin
          win   = 0;
          win_k = k;
          base  = (k == 0) ? 0 : longint'(b[k-1]) - longint'(a[k-1]);
          cost_windows++;
        end
        win++;
        fi++;
      end
      d = longint'(b[k]) - longint'(a[k]);
      if (fi == 0 && d != 0) begin
        error("cost", $sformatf(
              "%s: record %0d (pc 0x%08h) %0d cycles off before any raw error", pname, k, pb[k], d
              ));
        return;
      end
      c = d - base;
      if (c > 0 && int'(c) > worst_cost && win == 1) worst_cost = int'(c);
      if (fi != 0 && c > longint'(MaxReplayCycles * win)) begin
        error("cost", $sformatf(
              "%s: record %0d (pc 0x%08h) %0d cycles later after %0d raw error(s) (bound %0d each)",
              pname,
              k,
              pb[k],
              c,
              win,
              MaxReplayCycles
              ));
        return;
      end
    end
    if (d > longint'(MaxReplayCycles * f.size())) begin
      error("cost", $sformatf("%s: %0d cycles more in all for %0d raw errors", pname, d, f.size()));
    end
    idscp_dv_pkg::idscp_report::info(
        name, $sformatf("%s: %0d isolated raw errors, %0d cycles more in all", pname, f.size(), d));
  endfunction

  // Flagged words that reached retired instructions in the last run.
  function void count_replays(string pname);
    int unsigned gi = 0;
    int unsigned di = 0;
    int unsigned last_fetch[word_t];
    int unsigned last_load[word_t];
    bit counted[int unsigned];
    int unsigned lf = 0;
    int unsigned lo = 0;
    int unsigned ff = 0;
    int unsigned nflips = 0;
    foreach (env.itcm.grants[i]) if (env.itcm.grants[i].raw_err) nflips++;
    foreach (env.dtcm.grants[i]) if (env.dtcm.grants[i].raw_err) nflips++;
    flips_total += nflips;
    foreach (ssb.records[k]) begin
      idscp_pkg::retire_t r = ssb.records[k].rec;
      longint unsigned c = ssb.records[k].cycle;
      while (gi < env.itcm.grants.size() && env.itcm.grants[gi].cycle < c) begin
        last_fetch[env.itcm.grants[gi].addr[31:3]] = gi;
        gi++;
      end
      while (di < env.dtcm.grants.size() && env.dtcm.grants[di].cycle < c) begin
        if (!env.dtcm.grants[di].write) last_load[env.dtcm.grants[di].addr[31:2]] = di;
        di++;
      end
      if (r.trap) continue;
      if (last_fetch.exists(r.pc[31:3])) begin
        int unsigned g = last_fetch[r.pc[31:3]];
        if (env.itcm.grants[g].raw_err && !counted.exists(g)) begin
          counted[g] = 1;
          ff++;
        end
      end
      if (r.mem_valid && !r.mem_write && is_tcm(
              r.mem_addr
          ) && last_load.exists(
              r.mem_addr[31:2]
          )) begin
        int unsigned g = last_load[r.mem_addr[31:2]];
        if (env.dtcm.grants[g].raw_err) lf++;
        if (env.dtcm.grants[g].other_lane) lo++;
      end
    end
    loads_flagged += lf;
    loads_other_lane += lo;
    fetch_flagged += ff;
    idscp_dv_pkg::idscp_report::info(name, $sformatf(
                                     {
                                       "%s: %0d raw errors granted; retired loads of a flagged",
                                       " word %0d, of a word with an other-lane error %0d;",
                                       " flagged fetch blocks with retired instructions %0d"
                                     },
                                     pname,
                                     nflips,
                                     lf,
                                     lo,
                                     ff
                                     ));
  endfunction

  virtual task run();
    idscp_cc_replay_gen gen = new(env.cfg);
    void'($value$plusargs("cc_replay_n=%d", num_programs));
    start_monitors();
    for (int unsigned i = 0; i < num_programs; i++) begin
      idscp_cc_program g;
      longint unsigned ca[$];
      longint unsigned cb[$];
      word_t pa[$];
      word_t pb[$];
      string base = $sformatf("rnd%0d", i);
      word_t data = (i % 2 == 0) ? idscp_cc_spike_progs::Dtcm + 32'h400 : ItcmData;
      bit irq = (i % 4 == 3);
      bit ok;
      g = gen.generate_prog(base, data, Items, irq ? IrqMask : 32'h0);
      // Reference timing: no error, ideal responders.
      clear_raw_knobs();
      g.name = {base, "_clean"};
      run_spike(g, ok);
      take_cycles(ca, pa);
      // Isolated errors, ideal responders: the cost of each replay.
      clear_raw_knobs();
      env.knobs.raw_rand_pct = 25;
      env.knobs.raw_rand_gap = RawGap;
      g.name = {base, "_isolated"};
      run_spike(g, ok);
      take_cycles(cb, pb);
      if (ok) check_cost(g.name, ca, cb, pa, pb);
      if (last_ran) count_replays(g.name);
      // Dense errors under back-pressure and random latency (and interrupts).
      clear_raw_knobs();
      env.knobs.raw_rand_pct = 33;
      g.knobs.set_random_traffic();
      if (irq) begin
        g.rand_irq_mask   = IrqMask;
        g.rand_irq_period = 120;
      end
      g.name = {base, "_dense_bp"};
      run_spike(g, ok);
      if (last_ran) count_replays(g.name);
      clear_raw_knobs();
    end
  endtask

  virtual function void report();
    super.report();
    idscp_dv_pkg::idscp_report::info(name, $sformatf(
                                     {
                                       "raw errors granted %0d (data bit %0d, check bit %0d,",
                                       " other lane %0d); retired loads of a flagged word %0d,",
                                       " of a word with an other-lane error %0d; flagged fetch",
                                       " blocks with retired instructions %0d; worst cost of",
                                       " one replay %0d cycles over %0d windows (bound %0d)"
                                     },
                                     flips_total,
                                     env.itcm.num_rand_data + env.dtcm.num_rand_data,
                                     env.itcm.num_rand_check + env.dtcm.num_rand_check,
                                     env.dtcm.num_rand_other,
                                     loads_flagged,
                                     loads_other_lane,
                                     fetch_flagged,
                                     worst_cost,
                                     cost_windows,
                                     MaxReplayCycles
                                     ));
    if (loads_flagged == 0 || fetch_flagged == 0) begin
      error("replays", "no flagged word reached a retired load or a retired instruction");
    end
  endfunction

endclass
