// idscp_top_stream_test: streaming loads at 20-cycle AXI latency. The AXI memory answers every read
// 20 cycles after its AR handshake with consecutive beats and never back-pressures (fixed mode; an
// observer on the port checks both). Two runs, each booted from reset: hart 1 alone, then harts
// 1..4 at once. Each hart fills its own 8 KB buffer in cacheable external memory by stores (no
// write allocation, so the buffer stays cold), then streams it with unrolled word loads (32 per
// iteration) between two marker stores. Figure: bytes loaded by the retired loads between the
// markers over the cycles from the first issue (earliest start marker retire less the 3-cycle
// issue-to-retire distance) to the last retire of such a load. Prints "STREAM 4-hart", "STREAM
// 1-hart" (bytes/cycle) and whether the customer's 4.00 bytes/cycle is met; a missed target does
// not fail the test. Every hart's retire stream is compared with the reference model and with Spike
// (one run per case; in the four-hart case up to each hart's exit store), each hart's buffer sum
// with an independent computation.
class idscp_top_stream_test extends idscp_top_test;

  localparam real Target = 4.0;  // bytes per cycle, four harts
  localparam int unsigned Latency = 20;  // cycles from the AR handshake to the first R beat
  // Pipeline distance from issue (D) to retire (W): the first streaming load of a hart issues
  // after its start-marker store, at most this many cycles before that store retires.
  localparam int unsigned IssueToRetire = 3;
  // Buffers of stream.c (STREAM_BYTES, STREAM_SEED, STREAM_SEED_STEP).
  localparam int unsigned StreamBytes = 8192;
  localparam word_t Seed = 32'h2468_ACE1;
  localparam word_t SeedStep = 32'h9E37_79B9;
  localparam int MarkStart = 1;
  localparam int MarkEnd = 2;

  // AXI read channel as seen on the port: latency of each read, request-channel stalls.
  longint unsigned lat_min;
  longint unsigned lat_max;
  longint unsigned num_lat;
  longint unsigned ar_stalls;
  longint unsigned aw_stalls;
  longint unsigned w_stalls;

  function new(string name, idscp_top_env env);
    super.new(name, env);
  endfunction

  virtual function void configure();
    cc_prog = "cc_boot_ext";
    cmp_prog = "stream_1";
    cmp_entry = CmpEntryExt;
    hart_mask = 32'h2;
    max_cycles = 400000;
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
      if (vif.cb.ar_valid && vif.cb.ar_ready) ar_at[int'(vif.cb.ar.id)].push_back(cyc);
    end
  endtask

  // Sum of the words of hart h's buffer, generated as the program does.
  static function word_t ref_sum(int unsigned h);
    word_t seed = Seed + word_t'(h) * SeedStep;
    word_t sum = '0;
    for (int unsigned i = 0; i < StreamBytes / 4; i++) begin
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
      if (!hart_mask[h]) continue;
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

  // One run: boot, wait, check verdicts, mailbox and buffer sums, measure.
  task run_case(string label, output real bpc);
    clear_axi_stats();
    reset_and_boot();
    wait_done();
    check_results();
    check_aux();
    bpc = measure(label);
    check_axi_model(label);
  endtask

  virtual task body();
    real one;
    real four;
    fork
      axi_observer();
    join_none
    run_case("1-hart", one);
    print_stats();
    env.sb.final_check();
    env.axi_sb.final_check();
    cc_prog   = "cc_boot_ext4";
    cmp_prog  = "stream_4";
    hart_mask = 32'h1E;
    load_files();
    run_case("4-hart", four);
    $display("STREAM 4-hart %0.2f bytes/cycle", four);
    $display("STREAM 1-hart %0.2f bytes/cycle", one);
    $display("STREAM target %0.2f bytes/cycle: %s", Target, (four >= Target) ? "met" : "missed");
  endtask

endclass
