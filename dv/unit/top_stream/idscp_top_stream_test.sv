// idscp_top_stream_test: streaming loads at 20-cycle AXI latency. The AXI memory answers every read
// 20 cycles after its AR handshake with consecutive beats and never back-pressures (fixed mode; an
// observer on the port checks both). Four runs, each booted from reset: hart 1 alone, harts 1..4
// at once, harts 1..3 with hart 4 idle, and harts 1..3 with hart 4 making other read traffic.
// Each streaming hart fills its own buffers in cacheable external memory by stores (no write
// allocation: they stay cold), then (stream.c) streams its 8 KB loop buffer with an unrolled loop
// (markers 1, 2), and, code warmed in the I-cache, its 4 KB line buffer with a straight-line
// sequence of word loads from one base register set before it (markers 3, 4).
// Straight-line figure (the performance-targets measurement): bytes of the sequence's loads retired
// in the steady-state window, every hart inside its sequence (from the cycle the last hart retires
// its first load to the cycle the first hart retires its last load), over the window's cycles;
// also the window's stall cycles (no load retired) and the lives of the D-cache MSHR entries freed
// in the window (cycles from allocation to free, from the probe idscp_top_stream_probes). Loop
// figure (second row): bytes loaded between the loop markers over the cycles from the first issue
// (earliest start marker retire less the 3-cycle issue-to-retire distance) to the last retire of
// such a load. Prints "STREAM line 4-hart" (the target row), "STREAM loop 4-hart" and the 1-hart
// rows (bytes/cycle) and whether the customer's 4.00 bytes/cycle is met; a missed target does not
// fail the test. Traffic run (no target, reported, beside the 3-hart run without it): hart 4 makes
// an uncached device load every 64 cycles (or as fast as it can: it waits for each one's data)
// and after each one an I-cache refill (a 32-byte block of cold code, in I-cache sets the other
// harts' sequence does not use); the run prints the same figures for harts 1..3 and the refills
// and uncached loads seen on AR inside the window (the traffic must cover it).
// Every hart's retire stream is compared with the reference model and with Spike (in the
// several-hart cases up to each hart's exit store; the traffic hart, whose control flow follows
// mcycle, with the model only), each streaming hart's buffer sum with an independent computation.
// +stream_trace prints the AR handshakes, the last R beats and the load gaps of the sequences.
class idscp_top_stream_test extends idscp_top_test;

  localparam real Target = 4.0;  // bytes per cycle, four harts
  localparam int unsigned Latency = 20;  // cycles from the AR handshake to the first R beat
  // Pipeline distance from issue (D) to retire (W): the first streaming load of a hart issues
  // after its start-marker store, at most this many cycles before that store retires.
  localparam int unsigned IssueToRetire = 3;
  // Buffers of stream.c (STREAM_BYTES, LINE_BYTES, STREAM_SEED, STREAM_SEED_STEP).
  localparam int unsigned StreamBytes = 8192;
  localparam int unsigned LineBytes = 4096;
  localparam word_t Seed = 32'h2468_ACE1;
  localparam word_t SeedStep = 32'h9E37_79B9;
  localparam int MarkStart = 1;
  localparam int MarkEnd = 2;
  localparam int MarkLineStart = 3;
  localparam int MarkLineEnd = 4;

  // Harts whose sequences are measured (the others of hart_mask are idle or make other traffic),
  // and whether the run has the traffic hart.
  bit [31:0] stream_mask;
  bit traffic_run;
  // Other read traffic: AR handshake cycles of I-cache refills and uncached loads.
  longint unsigned ic_ar[$];
  longint unsigned unc_ar[$];

  // AXI read channel as seen on the port: latency of each read, request-channel stalls.
  longint unsigned lat_min;
  longint unsigned lat_max;
  longint unsigned num_lat;
  longint unsigned ar_stalls;
  longint unsigned aw_stalls;
  longint unsigned w_stalls;

  // Straight-line sequence as seen on the retire port: per hart, whether it is inside its
  // sequence, and the cycle and bytes of each load it retires there.
  // Cycle count of the observers (the MSHR probe time-stamps with it) and the MSHR entries'
  // lives: cycle of each free and cycles from the allocation to it.
  longint unsigned obs_cyc;
  longint unsigned life_at[$];
  longint unsigned life_len[$];
  bit trace;
  bit dctrace;  // +stream_dctrace: every retired load of the sequences

  bit in_line[MaxHarts];
  bit line_done[MaxHarts];
  longint unsigned line_cyc[MaxHarts][$];
  int unsigned line_bytes[MaxHarts][$];

  function new(string name, idscp_top_env env);
    super.new(name, env);
  endfunction

  virtual function void configure();
    cc_prog = "cc_boot_ext";
    cmp_prog = "stream_1";
    cmp_entry = CmpEntryExt;
    hart_mask = 32'h2;
    stream_mask = 32'h2;
    max_cycles = 600000;
    env.axi_mem.fixed_mode = 1'b1;
    env.axi_mem.fixed_latency = Latency;
  endfunction

  function void clear_axi_stats();
    lat_min   = '1;
    lat_max   = 0;
    num_lat   = 0;
    ar_stalls = 0;
    aw_stalls = 0;
    w_stalls  = 0;
    ic_ar.delete();
    unc_ar.delete();
    life_at.delete();
    life_len.delete();
  endfunction

  // Independent observer of the manager port: cycles from each AR handshake to the first R
  // beat of that read (per ID, in order), and request cycles with READY low.
  task axi_observer();
    virtual idscp_tb_axim_if vif = env.axi_mem.vif;
    longint unsigned cyc = 0;
    longint unsigned ar_at[int][$];
    bit in_burst[int];
    forever begin
      @(vif.cb);
      cyc++;
      if (!vif.rst_n) begin
        ar_at.delete();
        in_burst.delete();
        continue;
      end
      if (vif.cb.ar_valid && !vif.cb.ar_ready) ar_stalls++;
      if (vif.cb.aw_valid && !vif.cb.aw_ready) aw_stalls++;
      if (vif.cb.w_valid && !vif.cb.w_ready) w_stalls++;
      if (vif.cb.r_valid && vif.cb.r_ready) begin
        int id = int'(vif.cb.r.id);
        if (!in_burst.exists(id) || !in_burst[id]) begin
          if (ar_at.exists(id) && ar_at[id].size() != 0) begin
            longint unsigned lat = cyc - ar_at[id].pop_front();
            if (lat < lat_min) lat_min = lat;
            if (lat > lat_max) lat_max = lat;
            num_lat++;
          end else begin
            idscp_report::error(name, $sformatf("R beat of ID 0x%0h without a read", id));
          end
        end
        in_burst[id] = !vif.cb.r.last;
      end
      if (vif.cb.ar_valid && vif.cb.ar_ready) begin
        int unsigned src = int'(vif.cb.ar.id) >> (idscp_pkg::HartIdW + idscp_pkg::EpochW
                                                    + idscp_pkg::MemTagW);
        ar_at[int'(vif.cb.ar.id)].push_back(cyc);
        if (src == int'(idscp_pkg::MEM_SRC_IC)) ic_ar.push_back(cyc);
        if (src == int'(idscp_pkg::MEM_SRC_UNC)) unc_ar.push_back(cyc);
      end
      if (trace && vif.cb.ar_valid && vif.cb.ar_ready)
        $display("STREAM trace %0d AR id %0h addr %010h", cyc, vif.cb.ar.id, vif.cb.ar.addr);
      if (trace && vif.cb.r_valid && vif.cb.r_ready && vif.cb.r.last)
        $display("STREAM trace %0d R last id %0h", cyc, vif.cb.r.id);
    end
  endtask

  // Straight-line observer: loads that hart h retires between its markers 3 and 4.
  task line_observer();
    virtual idscp_tb_retire_if vif = env.mon.vif;
    longint unsigned cyc = 0;
    forever begin
      idscp_pkg::retire_t r;
      int unsigned h;
      @(vif.cb);
      cyc++;
      obs_cyc = cyc;
      r = vif.cb.cmp;
      if (!vif.cb.rst_n || r.valid !== 1'b1 || r.trap) continue;
      h = int'(r.hart);
      if (h >= MaxHarts) continue;
      if (r.mem_valid && r.mem_write && r.mem_addr == MarkBase + 4 * h && r.mem_be == 4'hF) begin
        if (r.mem_wdata == MarkLineStart) in_line[h] = 1'b1;
        if (r.mem_wdata == MarkLineEnd) begin
          in_line[h]   = 1'b0;
          line_done[h] = 1'b1;
        end
      end else if (in_line[h] && r.mem_valid && !r.mem_write) begin
        if (trace && line_cyc[h].size() != 0 && cyc - line_cyc[h][$] > 5)
          $display(
              "STREAM trace %0d hart %0d load %08h gap %0d",
              cyc,
              h,
              r.mem_addr,
              cyc - line_cyc[h][$]
          );
        if (dctrace) $display("DCR %0d h%0d %08h", cyc, h, r.mem_addr);
        line_cyc[h].push_back(cyc);
        line_bytes[h].push_back($countones(r.mem_be));
      end
    end
  endtask

  function void clear_line_stats();
    for (int unsigned h = 0; h < MaxHarts; h++) begin
      in_line[h]   = 1'b0;
      line_done[h] = 1'b0;
      line_cyc[h].delete();
      line_bytes[h].delete();
    end
  endfunction

  // Steady-state window of the straight-line sequences: from the cycle the last hart retires its
  // first load to the cycle the first hart retires its last load; bytes retired in it over its
  // cycles, and its cycles without a load retire.
  function real measure_line(string label, output longint unsigned first,
                             output longint unsigned last);
    longint unsigned bytes = 0;
    longint unsigned loads = 0;
    longint unsigned cycles;
    longint unsigned stalls;
    first = 0;
    last  = '1;
    for (int unsigned h = 1; h < MaxHarts; h++) begin
      int unsigned b = 0;
      if (!stream_mask[h]) continue;
      foreach (line_bytes[h][i]) b += line_bytes[h][i];
      if (!line_done[h] || line_cyc[h].size() == 0) begin
        idscp_report::error(name, $sformatf(
                            "%s: straight-line markers of hart %0d not seen", label, h));
        return 0.0;
      end
      void'(idscp_report::check(
          b == LineBytes,
          name,
          $sformatf(
              "%s: hart %0d loaded %0d bytes in its straight-line sequence, expected %0d",
              label,
              h,
              b,
              LineBytes)
      ));
      $display("STREAM line %s hart %0d: first load at %0d, last load at %0d", label, h,
               line_cyc[h][0], line_cyc[h][$]);
      if (line_cyc[h][0] > first) first = line_cyc[h][0];
      if (line_cyc[h][$] < last) last = line_cyc[h][$];
    end
    if (last < first) begin
      idscp_report::error(name, $sformatf(
                          "%s: the harts' straight-line sequences do not overlap", label));
      return 0.0;
    end
    for (int unsigned h = 1; h < MaxHarts; h++) begin
      if (!stream_mask[h]) continue;
      foreach (line_cyc[h][i]) begin
        if (line_cyc[h][i] >= first && line_cyc[h][i] <= last) begin
          bytes += line_bytes[h][i];
          loads++;
        end
      end
    end
    cycles = last - first + 1;
    // One compute retire per cycle: the cycles with a load are the loads (and, in the traffic
    // run, cycles without one include the traffic hart's retires).
    stalls = cycles - loads;
    $display("STREAM line %s window: %0d..%0d, %0d cycles, %0d bytes, %0d stall cycles", label,
             first, last, cycles, bytes, stalls);
    return real'(bytes) / real'(cycles);
  endfunction

  // Sum of the words of hart h's buffers (loop buffer, then line buffer), generated as the
  // program does.
  static function word_t ref_sum(int unsigned h);
    word_t seed = Seed + word_t'(h) * SeedStep;
    word_t sum = '0;
    for (int unsigned i = 0; i < (StreamBytes + LineBytes) / 4; i++) begin
      seed = seed * 32'd1664525 + 32'd1013904223;
      sum  = sum + seed;
    end
    return sum;
  endfunction

  task check_aux();
    idscp_axi_pkg::axi_resp_e resp;
    word_t v;
    for (int unsigned h = 1; h < MaxHarts; h++) begin
      if (!hart_mask[h]) continue;
      env.host.read32(AuxBase + 4 * h, v, resp);
      if (!stream_mask[h]) begin
        // The traffic hart's word: its count of uncached loads.
        void'(idscp_report::check(
            resp == idscp_axi_pkg::AXI_RESP_OKAY && v != 0,
            name,
            $sformatf(
                "traffic hart %0d made %0d uncached loads (%0d)", h, v, resp)
        ));
        continue;
      end
      void'(idscp_report::check(
          resp == idscp_axi_pkg::AXI_RESP_OKAY && v == ref_sum(
              h
          ),
          name,
          $sformatf(
              "hart %0d buffer sum 0x%08h (%0d), expected 0x%08h", h, v, resp, ref_sum(h))
      ));
    end
  endtask

  // Bytes loaded by the retired loads between each hart's markers, over the cycles from the
  // first issue (the earliest start-marker retire less IssueToRetire) to the last retire of a
  // streaming load of any hart.
  function real measure(string label);
    longint unsigned first = '1;
    longint unsigned last = 0;
    longint unsigned bytes = 0;
    longint unsigned cycles;
    for (int unsigned h = 1; h < MaxHarts; h++) begin
      longint unsigned b;
      bit seen;
      if (!stream_mask[h]) continue;
      seen = env.sb.mark_cycle[h].exists(MarkStart);
      seen &= env.sb.mark_cycle[h].exists(MarkEnd);
      if (!seen) begin
        idscp_report::error(name, $sformatf("%s: markers of hart %0d not seen", label, h));
        return 0.0;
      end
      b = env.sb.mark_load_bytes[h][MarkEnd] - env.sb.mark_load_bytes[h][MarkStart];
      void'(idscp_report::check(
          b == StreamBytes,
          name,
          $sformatf(
              "%s: hart %0d loaded %0d bytes between its markers, expected %0d",
              label,
              h,
              b,
              StreamBytes)
      ));
      $display("STREAM %s hart %0d: start marker at %0d, last streaming load at %0d", label, h,
               env.sb.mark_cycle[h][MarkStart], env.sb.mark_load_cycle[h][MarkEnd]);
      bytes += b;
      if (env.sb.mark_cycle[h][MarkStart] < first) first = env.sb.mark_cycle[h][MarkStart];
      if (env.sb.mark_load_cycle[h][MarkEnd] > last) last = env.sb.mark_load_cycle[h][MarkEnd];
    end
    first -= IssueToRetire;
    cycles = last - first + 1;
    $display("STREAM %s window: %0d bytes in %0d cycles (%0d..%0d)", label, bytes, cycles, first,
             last);
    return real'(bytes) / real'(cycles);
  endfunction

  function void check_axi_model(string label);
    $display("STREAM %s AXI: %0d reads, latency %0d..%0d cycles, stalls AR %0d AW %0d W %0d",
             label, num_lat, lat_min, lat_max, ar_stalls, aw_stalls, w_stalls);
    void'(idscp_report::check(
        num_lat != 0 && lat_min == Latency && lat_max == Latency,
        name,
        $sformatf(
            "%s: AXI read latency %0d..%0d, expected %0d", label, lat_min, lat_max, Latency)
    ));
    void'(idscp_report::check(
        ar_stalls == 0 && aw_stalls == 0 && w_stalls == 0,
        name,
        $sformatf(
            "%s: AXI back-pressure seen (AR %0d AW %0d W %0d cycles)",
            label,
            ar_stalls,
            aw_stalls,
            w_stalls)
    ));
  endfunction

  // One run: boot, wait, check verdicts, mailbox and buffer sums, measure both sequences.
  // Lives of the MSHR entries freed inside the window [first, last]: count, range, mean.
  function void report_mshr_life(string label, longint unsigned first, longint unsigned last);
    longint unsigned n = 0;
    longint unsigned sum = 0;
    longint unsigned lo = '1;
    longint unsigned hi = 0;
    foreach (life_at[i]) begin
      if (life_at[i] < first || life_at[i] > last) continue;
      n++;
      sum += life_len[i];
      if (life_len[i] < lo) lo = life_len[i];
      if (life_len[i] > hi) hi = life_len[i];
    end
    if (n == 0) begin
      idscp_report::error(name, $sformatf("%s: no MSHR entry freed in the window", label));
      return;
    end
    $display(
        "STREAM line %s MSHR life: %0d entries freed in the window, %0d..%0d cycles, mean %0.1f",
        label, n, lo, hi, real'(sum) / real'(n));
  endfunction

  // Other read traffic inside the window [first, last]: I-cache refills and uncached loads.
  function void report_traffic(string label, longint unsigned first, longint unsigned last);
    int unsigned ic = 0;
    int unsigned unc = 0;
    foreach (ic_ar[i]) if (ic_ar[i] >= first && ic_ar[i] <= last) ic++;
    foreach (unc_ar[i]) if (unc_ar[i] >= first && unc_ar[i] <= last) unc++;
    $display("STREAM line %s other traffic in the window: %0d I-cache refills, %0d uncached loads",
             label, ic, unc);
    $display("STREAM line %s other traffic: a refill per %0.1f cycles, an uncached load per %0.1f",
             label, real'(last - first + 1) / real'(ic), real'(last - first + 1) / real'(unc));
    // The traffic hart waits for each uncached load's data, so it makes them at its own pace
    // when that is slower than one per 64 cycles; the traffic must still cover the window.
    void'(idscp_report::check(
        ic * 256 >= last - first + 1 && unc * 256 >= last - first + 1,
        name,
        $sformatf(
            "%s: the other traffic did not cover the window (%0d refills, %0d uncached)",
            label,
            ic,
            unc)
    ));
  endfunction

  // One run: boot, wait, check verdicts, mailbox and buffer sums, measure both sequences.
  task run_case(string label, output real loop_bpc, output real line_bpc);
    longint unsigned first;
    longint unsigned last;
    clear_axi_stats();
    clear_line_stats();
    reset_and_boot();
    wait_done();
    check_results();
    check_aux();
    loop_bpc = measure(label);
    line_bpc = measure_line(label, first, last);
    report_mshr_life(label, first, last);
    if (traffic_run) report_traffic(label, first, last);
    check_axi_model(label);
  endtask

  // MSHR probe: an entry freed at obs_cyc after life cycles.
  function void note_mshr_life(longint unsigned life);
    life_at.push_back(obs_cyc);
    life_len.push_back(life);
  endfunction

  virtual task body();
    real one;
    real four;
    real line_one;
    real line_four;
    real three;
    real line_three;
    real three_t;
    real line_three_t;
    trace   = $test$plusargs("stream_trace");
    dctrace = $test$plusargs("stream_dctrace");
    fork
      axi_observer();
      line_observer();
    join_none
    run_case("1-hart", one, line_one);
    print_stats();
    env.sb.final_check();
    env.axi_sb.final_check();
    cc_prog = "cc_boot_ext4";
    cmp_prog = "stream_4";
    hart_mask = 32'h1E;
    stream_mask = 32'h1E;
    load_files();
    run_case("4-hart", four, line_four);
    print_stats();
    env.sb.final_check();
    env.axi_sb.final_check();
    // Harts 1..3 stream, hart 4 idle; then the same while hart 4 makes I-cache refills and
    // uncached loads.
    cmp_prog = "stream_3";
    stream_mask = 32'h0E;
    load_files();
    run_case("3-hart", three, line_three);
    print_stats();
    env.sb.final_check();
    env.axi_sb.final_check();
    cmp_prog = "stream_t";
    traffic_run = 1'b1;
    load_files();
    spike_logs[4] = null;
    run_case("3-hart+traffic", three_t, line_three_t);
    $display("STREAM line 4-hart %0.2f bytes/cycle", line_four);
    $display("STREAM loop 4-hart %0.2f bytes/cycle", four);
    $display("STREAM line 1-hart %0.2f bytes/cycle", line_one);
    $display("STREAM loop 1-hart %0.2f bytes/cycle", one);
    $display("STREAM line 3-hart %0.2f bytes/cycle", line_three);
    $display("STREAM loop 3-hart %0.2f bytes/cycle", three);
    $display("STREAM line 3-hart+traffic %0.2f bytes/cycle", line_three_t);
    $display("STREAM loop 3-hart+traffic %0.2f bytes/cycle", three_t);
    $display("STREAM target %0.2f bytes/cycle (line 4-hart): %s", Target,
             (line_four >= Target) ? "met" : "missed");
  endtask

endclass
