// idscp_top_seu_test: single-event-upset (SEU) injection into the complex (doc/seu.rst).
// Workload: the supervision firmware seu_cc on the control core (EMU handler, watchdog kicks
// gated by the heartbeat flags, restart of a timed-out hart from its known-good context) and the
// CRC32 program seu_crc on compute harts 1..4. Each run resets the complex, loads the images,
// releases the control core and, for an injection, raises the injector's request (idscp_seu_ctrl)
// in the cycle of the upset (counted from the boot release); the run ends with the firmware's
// verdict or at the hang limit. The mailbox and STATUS.VOTER are then read through the AXI
// subordinate and the run is classified (class_e). The retire scoreboard is not run: an upset or
// a restart changes the instruction streams on purpose; the results decide.
// Modes (plusargs):
//   +seu_golden                        one run without upset: prints SEU_GOLDEN with its length
//   +seu_target=<i> +seu_bit=<b> +seu_word=<w> +seu_cycle=<c> +seu_run_cycles=<golden length>
//   [+seu_group=<g>] [+seu_frame=<f>]  one injection (the campaign runner dv/seu/run_seu.py);
//                                      no plusarg of this mode starts with "seu_golden", which
//                                      $test$plusargs would take for the golden mode
//   default (make test): a golden run, then every line of +seu_sample=<file> (default
//   build/seu/sample_test.txt) in turn, line k in time frame k mod SeuFrames.
// Every injection prints one SEU_RESULT line. The test fails on a golden run that does not pass,
// on any control-core upset that changes a result or is not counted by the voter, on an
// unlogged upset of a protected array, and on a target the injector does not know.
class idscp_top_seu_test extends idscp_top_test;

  typedef enum int {
    CLS_PASS,           // all results right, no restart
    CLS_RECOVERED,      // results right after a watchdog restart
    CLS_NOT_RECOVERED,  // a result wrong or a hart abandoned at the end
    CLS_HANG            // no verdict of the control core within the hang limit
  } class_e;

  // Time frames of the method (doc/seu.rst): m = 10.
  localparam int unsigned SeuFrames = 10;
  // Hang limit of a run: HangFactor golden lengths plus RecoveryCycles (seu_cc.c: up to two
  // restarts of a hart, each after a stage-1 time-out of 3000 clk_aon = 12000 clk_core cycles
  // and followed by a new run of the program).
  localparam int unsigned HangFactor = 4;
  localparam int unsigned RecoveryCycles = 30000;
  // Upper bound of a golden run (cycles from the boot release).
  localparam int unsigned GoldenLimit = 400000;
  localparam int unsigned SeuHarts = 32'h1E;
  localparam int unsigned SeuFirstHart = 1;
  localparam int unsigned SeuLastHart = 4;
  // seu_test.h: log words and CRC parameters.
  localparam word_t SeuLogBase = MboxBase + 32'hE0;
  localparam int unsigned LogCcCrc = 0;
  localparam int unsigned LogEmuRecords = 1;
  localparam int unsigned LogEmuSources = 2;
  localparam int unsigned LogRestarts = 3;
  localparam int unsigned LogGaveUp = 6;
  localparam int unsigned NumLogWords = 8;
  localparam int unsigned SeuCcBytes = 64;
  localparam word_t SeuCcSeed = 32'h2468_ACE1;
  localparam int unsigned SeuCmpBytes = 32;
  localparam word_t SeuCmpSeed = 32'h1234_5678;
  localparam word_t SeuCmpStep = 32'h9E37_79B9;
  localparam word_t StatusVoter = 32'h0020_3020;

  typedef struct {
    string group;
    int unsigned target;
    int unsigned bit_idx;
    int unsigned word;
  } inj_t;

  typedef struct {
    class_e          cls;
    bit              cc_ok;             // control-core verdict 1 and its own CRC right
    bit              cmp_ok;            // every compute hart's words right
    word_t           verdict;
    word_t           voter;
    word_t           log[NumLogWords];
    longint unsigned cycles;
  } run_t;

  longint unsigned golden_cycles = 0;
  int unsigned num_fail = 0;
  // Target kinds by index, from build/seu/targets.tsv.
  string tgt_kind[int unsigned];
  int unsigned tgt_src[int unsigned];
  string tgt_path[int unsigned];

  function new(string name, idscp_top_env env);
    super.new(name, env);
  endfunction

  virtual function void configure();
    cc_prog   = "seu_cc";
    cmp_prog  = "seu_crc";
    cmp_entry = CmpEntryExt;
    hart_mask = SeuHarts;
    use_spike = 1'b0;
  endfunction

  // ------------------------------------------------------------------------------ models
  static function word_t crc32(byte unsigned b[$]);
    word_t crc = '1;
    foreach (b[i]) begin
      crc ^= word_t'(b[i]);
      for (int k = 0; k < 8; k++) crc = (crc >> 1) ^ (32'hEDB8_8320 & (32'h0 - (crc & 32'h1)));
    end
    return ~crc;
  endfunction

  static function word_t lcg_crc(word_t seed, int unsigned n);
    byte unsigned b[$];
    for (int unsigned i = 0; i < n; i++) begin
      seed = seed * 32'd1664525 + 32'd1013904223;
      b.push_back(seed[31:24]);
    end
    return crc32(b);
  endfunction

  function void read_targets();
    int fd = $fopen("build/seu/targets.tsv", "r");
    string line;
    if (fd == 0) idscp_report::fatal(name, "build/seu/targets.tsv missing");
    while ($fgets(
        line, fd
    )) begin
      int unsigned idx, width, depth;
      int src;
      string grp, kind, path;
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%d %s %s %d %d %d %s", idx, grp, kind, width, depth, src, path) == 7) begin
        tgt_kind[idx] = kind;
        tgt_src[idx]  = (src < 0) ? 0 : src;
        tgt_path[idx] = path;
      end
    end
    $fclose(fd);
  endfunction

  // ------------------------------------------------------------------------------ one run
  // Agents only: no retire or AXI scoreboard (see the header).
  task start_agents();
    fork
      env.axi_mem.run();
      env.host.run();
      env.apb.run();
      env.irq.run();
      env.mon.run();
      watch_retire();
    join_none
  endtask

  bit cc_seen;
  word_t cc_value;

  task watch_retire();
    idscp_top_retire_item it;
    forever begin
      env.mon.out_mbx.get(it);
      if (it.r.hart == 0 && !it.r.trap && it.r.mem_valid && it.r.mem_write &&
          it.r.mem_addr == CcStatus && !cc_seen) begin
        cc_seen  = 1'b1;
        cc_value = it.r.mem_wdata;
      end
    end
  endtask

  // One run: an injection at offset inj_cycle after the boot release when do_inj is set.
  task run_once(bit do_inj, inj_t inj, longint unsigned inj_cycle, longint unsigned limit,
                output run_t r);
    idscp_axi_pkg::axi_resp_e resp;
    word_t v;
    cc_seen  = 1'b0;
    cc_value = '0;
    idscp_seu_ctrl::clear();
    reset_and_boot();
    if (do_inj) begin
      while (env.cycle() < release_cycle + inj_cycle) env.wait_cycles(1);
      idscp_seu_ctrl::request(inj.target, inj.bit_idx, inj.word, tgt_kind[inj.target] == "array");
      wait (idscp_seu_ctrl::done);
    end
    while (!cc_seen && env.cycle() < release_cycle + limit) env.wait_cycles(1);
    r.cycles = env.cycle() - release_cycle;
    env.wait_cycles(drain_cycles);
    r.verdict = cc_value;
    env.host.read32(StatusVoter, r.voter, resp);
    for (int unsigned i = 0; i < NumLogWords; i++) begin
      env.host.read32(SeuLogBase + 4 * i, r.log[i], resp);
    end
    r.cc_ok  = cc_seen && cc_value == 32'h1 && r.log[LogCcCrc] == lcg_crc(SeuCcSeed, SeuCcBytes);
    r.cmp_ok = 1'b1;
    for (int unsigned h = SeuFirstHart; h <= SeuLastHart; h++) begin
      env.host.read32(MboxResult + 4 * h, v, resp);
      if (v != Crc32Check) r.cmp_ok = 1'b0;
      env.host.read32(MboxDone + 4 * h, v, resp);
      if (v != DoneMagic) r.cmp_ok = 1'b0;
      env.host.read32(AuxBase + 4 * h, v, resp);
      if (v != lcg_crc(SeuCmpSeed + h * SeuCmpStep, SeuCmpBytes)) r.cmp_ok = 1'b0;
    end
    if (!cc_seen) r.cls = CLS_HANG;
    else if (!r.cc_ok || !r.cmp_ok || r.log[LogGaveUp] != 0) r.cls = CLS_NOT_RECOVERED;
    else if (r.log[LogRestarts] != 0) r.cls = CLS_RECOVERED;
    else r.cls = CLS_PASS;
    // No upset is carried into the next run of this simulation.
    if (do_inj) begin
      idscp_seu_ctrl::restore = 1'b1;
      wait (!idscp_seu_ctrl::restore);
    end
  endtask

  task golden();
    run_t r;
    inj_t none;
    run_once(1'b0, none, 0, GoldenLimit, r);
    golden_cycles = r.cycles;
    $display("SEU_GOLDEN cycles=%0d class=%s voter=%0d emu_records=%0d restarts=%0d", r.cycles,
             r.cls.name(), r.voter, r.log[LogEmuRecords], r.log[LogRestarts]);
    void'(idscp_report::check(
        r.cls == CLS_PASS && r.voter == 0 && r.log[LogEmuRecords] == 0,
        name,
        $sformatf(
            "golden run: class %s, verdict 0x%0h, voter %0d, EMU records %0d",
            r.cls.name(),
            r.verdict,
            r.voter,
            r.log[LogEmuRecords])
    ));
  endtask

  // One injection and its SEU_RESULT line; returns 0 when it fails the campaign.
  task inject_one(inj_t inj, int unsigned frame, longint unsigned off);
    run_t r;
    string arr = "-";
    string cc_change = "-";
    string line;
    bit ok = 1'b1;
    int unsigned src;
    if (!tgt_kind.exists(inj.target)) begin
      idscp_report::error(name, $sformatf("target %0d not in the target list", inj.target));
      return;
    end
    src = tgt_src[inj.target];
    run_once(1'b1, inj, off, HangFactor * golden_cycles + RecoveryCycles, r);
    if (!idscp_seu_ctrl::found) begin
      idscp_report::error(name, $sformatf("target %0d unknown to the injector", inj.target));
      ok = 1'b0;
    end
    if (tgt_kind[inj.target] == "array") begin
      if (idscp_seu_ctrl::emu_events[src] != 0) arr = "logged";
      else if (idscp_seu_ctrl::reads == 0) arr = "not_read";
      else begin
        arr = "not_logged";
        ok  = 1'b0;
      end
    end
    if (inj.group == "ctrl") begin
      cc_change = (r.cls == CLS_PASS) ? "no" : "yes";
      if (r.cls != CLS_PASS || r.voter == 0) ok = 1'b0;
    end
    // One result line, built in pieces (a format string must be a single literal).
    line = $sformatf(
        "SEU_RESULT group=%s target=%0d bit=%0d word=%0d frame=%0d cycle=%0d",
        inj.group,
        inj.target,
        inj.bit_idx,
        inj.word,
        frame,
        off
    );
    line = {
      line,
      $sformatf(
          " class=%s cc_change=%s voter=%0d restarts=%0d",
          r.cls.name(),
          cc_change,
          r.voter,
          r.log[LogRestarts]
      )
    };
    line = {
      line,
      $sformatf(
          " array=%s reads=%0d emu=%0d cycles=%0d path=%s",
          arr,
          idscp_seu_ctrl::reads,
          idscp_seu_ctrl::emu_events[src],
          r.cycles,
          tgt_path[inj.target]
      )
    };
    $display("%s", line);
    if (!ok) begin
      num_fail++;
      idscp_report::error(name, $sformatf(
                          "upset group %s target %0d bit %0d word %0d: class %s voter %0d array %s",
                          inj.group,
                          inj.target,
                          inj.bit_idx,
                          inj.word,
                          r.cls.name(),
                          r.voter,
                          arr
                          ));
    end
  endtask

  // Cycle of frame f: a fixed-seed uniform offset inside the f-th of SeuFrames equal frames.
  function longint unsigned frame_cycle(int unsigned f);
    longint unsigned len = golden_cycles / SeuFrames;
    return f * len + ($urandom % (len == 0 ? 1 : len));
  endfunction

  virtual task run();
    inj_t inj;
    int unsigned frame = 0;
    longint unsigned cyc;
    int unsigned target;
    int unsigned arg;
    string group;
    string sample = "build/seu/sample_test.txt";
    configure();
    load_files();
    read_targets();
    start_agents();
    if ($test$plusargs("seu_golden")) begin
      golden();
      return;
    end
    if ($value$plusargs("seu_target=%d", target)) begin
      // Plusargs are read into plain variables, then copied into the request.
      inj.target = target;
      if (!$value$plusargs("seu_group=%s", group)) group = "";
      inj.group = group;
      if ($value$plusargs("seu_bit=%d", arg)) inj.bit_idx = arg;
      else inj.bit_idx = 0;
      if ($value$plusargs("seu_word=%d", arg)) inj.word = arg;
      else inj.word = 0;
      if (!$value$plusargs("seu_frame=%d", frame)) frame = 0;
      if (!$value$plusargs("seu_run_cycles=%d", golden_cycles))
        idscp_report::fatal(name, "+seu_run_cycles=<n> missing");
      if (!$value$plusargs("seu_cycle=%d", cyc)) idscp_report::fatal(name, "+seu_cycle missing");
      inject_one(inj, frame, cyc);
      return;
    end
    void'($value$plusargs("seu_sample=%s", sample));
    golden();
    begin
      int fd = $fopen(sample, "r");
      string line;
      int unsigned k = 0;
      if (fd == 0) idscp_report::fatal(name, {"sample file missing: ", sample});
      while ($fgets(
          line, fd
      )) begin
        if (line.len() == 0 || line[0] == "#") continue;
        if ($sscanf(line, "%s %d %d %d", inj.group, inj.target, inj.bit_idx, inj.word) != 4)
          continue;
        frame = k % SeuFrames;
        inject_one(inj, frame, frame_cycle(frame));
        k++;
      end
      $fclose(fd);
      idscp_report::info(name, $sformatf("%0d injections, %0d failing the campaign", k, num_fail));
      if (k == 0) idscp_report::error(name, "no injection in the sample");
    end
  endtask

  virtual function void report();
  endfunction

endclass
