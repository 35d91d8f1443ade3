// idscp_top_seu_test: single-event-upset (SEU) injection into the complex (doc/seu.rst), the
// class of the samples top_seu_ctrl, top_seu_sup and top_seu_array (make test) and of the
// campaign runs (top_seu, make seu).
// Workload: the supervision firmware seu_cc on the control core (EMU handler, watchdog kicks
// gated by the heartbeat flags, restart of a timed-out hart from its known-good context) and the
// CRC32 program seu_crc on compute harts 1..4; when every hart is done (the end of the workload,
// the firmware's store of SEU_SWEEP_GO) the sweep reads every protected array through its check
// (the harts their register files and the D-cache, the control core the TCM words and the I-cache
// check walk); then the firmware's verdict.
// Boot: a run starts with a reset at a fixed phase of both clocks. The golden run boots through
// the AXI subordinate (TCM init engine, images loaded in INCR bursts); the injection runs boot
// through the back door (idscp_seu_backdoor: the same TCM words written directly, the init
// engine ended) with the golden run's next AXI ID; both boots start the release write in the
// same cycle of the clk_aon period, so that from the release on both give the same run (checked:
// the back-door golden run must have the golden run's lengths). +seu_boot=full boots every run
// through the AXI subordinate.
// An injection raises the injector's request (idscp_seu_ctrl) in the cycle of the upset, counted
// from the boot release (the DUT's assertions are off from the upset on: the results decide);
// the run ends with the firmware's verdict or at the hang limit; the
// mailbox, STATUS.VOTER and the sweep status are read through the AXI subordinate and the run is
// classified (class_e), an array upset in addition (arr_class). The retire scoreboard is not run:
// an upset or a restart changes the instruction streams on purpose; the results decide.
// Modes (plusargs):
//   +seu_golden                        (top_seu) the golden run through the AXI subordinate and
//                                      the back door: prints SEU_GOLDEN with the lengths and the
//                                      boot parameters of the back door
//   +seu_target=<i> +seu_bit=<b> +seu_word=<w> +seu_cycle=<c> +seu_run_cycles=<work length>
//   +seu_total_cycles=<run length> +seu_boot_id=<id> +seu_golden_irq=<edges> [+seu_group=<g>]
//   [+seu_frame=<f>] [+seu_boot=full]  (top_seu) one injection (the campaign runner
//                                      dv/seu/run_seu.py, method fresh)
//   +seu_batch=<file> +seu_jobs=<n> +seu_job_timeout=<s> and the golden parameters above
//                                      (top_seu) a batch: the golden run copied at the cycle of
//                                      each injection of the file (method fork; see the batch
//                                      mode below)
//   default (top_seu_ctrl, top_seu_sup, top_seu_array): the golden run, the back-door golden run,
//   then every line of build/seu/sample_<ctrl|sup|array>.txt in turn, line k of n in time frame
//   k * m / n (a directed line names its frame in a fifth field).
//   +seu_dir=<folder> names the folder of targets.tsv and the samples (default build/seu).
// Every injection prints one SEU_RESULT line. Each failure is reported as "check <name>: ...":
//   golden          the golden run does not pass, logs an EMU record or has an EMU event
//   backdoor        the back door does not write what the AXI load wrote, or its golden run
//                   differs from the golden run
//   injector        a target the injector or the target list does not know
//   ctrl_result     a control-core upset changed a result (any class but CLS_PASS)
//   ctrl_voter      a control-core upset not counted by the voter (STATUS.VOTER 0)
//   sup_result      a supervision-unit upset (group sup) that changed a result, lost or invented
//                   an EMU record or event, or changed the rising edges of an interrupt line of
//                   a hart or of the watchdog's reset request (the watchdog's time-outs are
//                   interrupt lines of the control core) against the golden run (see sup_rules)
//   sup_voter       an upset of a copy of a triplicated supervision register without a voter
//                   event of its unit
//   array_logged    an array upset that its check examined, with no EMU event of its source
//   array_swept     an array upset neither examined nor overwritten (the sweep did not reach
//                   it), but for a bit of a line left invalid (arr_class)
//   batch           a batch's own run failed before a copy or is not the golden run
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
  // Reset: cycles held, and the release delays after a clk_aon edge (rst_aon_ni first).
  localparam int unsigned ResetCycles = 20;
  localparam realtime AonRelease = 1.3ns;
  localparam realtime CoreRelease = 3.1ns;
  // clk_core cycles per clk_aon cycle (tb_top: 2.5 ns and 10 ns), and the cycle of that period
  // (counted from the reset release) in which every boot's release write starts.
  localparam int unsigned AonRatio = 4;
  localparam int unsigned ReleasePhase = 0;
  // seu_test.h: log and sweep words, CRC parameters.
  localparam word_t SeuLogBase = MboxBase + 32'hE0;
  localparam word_t SeuSweepGo = MboxBase + 32'h44;
  localparam word_t SeuSweepStatus = MboxBase + 32'h48;
  localparam word_t SeuSweepMagic = 32'h5EE9_5EE9;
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
  // SEU_SWEEP_STATUS of a complete sweep: harts 1..4 swept, I-cache walk and TCM pass done.
  localparam word_t GoldenSweep = 32'h31E;
  // Supervision units of the sup group (instance path below the DUT) and their voter sources.
  localparam int unsigned NumSupUnits = 6;
  localparam string SupPrefix[NumSupUnits] = '{
      "u_periph.u_wdt.",
      "u_periph.u_rc.",
      "u_periph.u_emu.",
      "u_periph.u_intc.",
      "u_periph.u_status.",
      "u_periph.u_rb.u_priv."
  };
  localparam idscp_pkg::err_src_e SupVoterSrc[NumSupUnits] = '{
      idscp_pkg::ERR_SRC_WDT_VOTER,
      idscp_pkg::ERR_SRC_RC_VOTER,
      idscp_pkg::ERR_SRC_EMU_VOTER,
      idscp_pkg::ERR_SRC_INTC_VOTER,
      idscp_pkg::ERR_SRC_RB_VOTER,
      idscp_pkg::ERR_SRC_RB_VOTER
  };
  // The control core's EMU interrupt line in the injector's line vector (local interrupt 0).
  localparam int unsigned CcEmuLine = idscp_pkg::CcLocalEmu;

  typedef struct {
    string group;
    int unsigned target;
    int unsigned bit_idx;
    int unsigned word;
    int frame;  // frame of a directed sample line, -1: by the line's position
  } inj_t;

  typedef struct {
    class_e          cls;
    bit              cc_ok;             // control-core verdict 1 and its own CRC right
    bit              cmp_ok;            // every compute hart's words right
    word_t           verdict;
    word_t           voter;
    word_t           sweep;             // SEU_SWEEP_STATUS
    word_t           log[NumLogWords];
    longint unsigned work;              // cycles from the release to the end of the workload
    longint unsigned cycles;            // cycles from the release to the verdict
  } run_t;

  // Golden run and the back door's boot parameter.
  longint unsigned golden_work = 0;
  longint unsigned golden_cycles = 0;
  int unsigned boot_id = 0;  // the host agent's next AXI ID at the golden run's release write
  longint unsigned boot_start;  // cycle of the release write's start in this run
  bit cheap = 1'b1;  // injection runs boot through the back door
  bit image_ready = 1'b0;
  int unsigned num_fail = 0;
  // Folder of the target list and the samples (+seu_dir; the campaign's is build/seu/campaign).
  string seu_dir = "build/seu";
  // Rising edges of every interrupt line in the golden run (idscp_seu_ctrl::irq_edges).
  int unsigned golden_irq[idscp_seu_ctrl::MaxIrqLines];
  // Target kinds by index, from <seu_dir>/targets.tsv.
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

  // A failure of check chk (the known-issue mechanism of make test matches the name).
  function void fail(string chk, string msg);
    idscp_report::error(name, $sformatf("check %s: %s", chk, msg));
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
    int fd = $fopen({seu_dir, "/targets.tsv"}, "r");
    string line;
    if (fd == 0) idscp_report::fatal(name, {"check injector: missing ", seu_dir, "/targets.tsv"});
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

  // ------------------------------------------------------------------------------ boot
  // The words of image img in [base, base + bytes), by address, into value.
  function void add_runs(idscp_top_image img, word_t base, int unsigned bytes,
                         ref word_t value[word_t]);
    word_t starts[$];
    int unsigned lens[$];
    word_t words[$];
    int unsigned n = 0;
    img.word_runs(base, base + bytes, starts, lens, words);
    foreach (starts[i]) begin
      for (int unsigned j = 0; j < lens[i]; j++) begin
        value[starts[i]+4*j] = words[n];
        n++;
      end
    end
  endfunction

  // Back-door image: every codeword of the ITCM lanes and DTCM banks after the init engine and
  // the image load through the AXI subordinate (load_tcm: the firmware's words, then the compute
  // program's; bytes of a loaded word that no image holds are 0; other words 0).
  function void build_image();
    int unsigned itcm_rows = env.cfg.itcm_bytes / 8;
    int unsigned bank_words = env.cfg.dtcm_bytes / 8;
    word_t value[word_t];
    idscp_top_image imgs[2];
    imgs[0] = cc_img;
    imgs[1] = cmp_img;
    foreach (imgs[k]) begin
      add_runs(imgs[k], idscp_pkg::ItcmBase, env.cfg.itcm_bytes, value);
      add_runs(imgs[k], idscp_pkg::DtcmBase, env.cfg.dtcm_bytes, value);
    end
    for (int unsigned r = 0; r < idscp_seu_ctrl::NumTcmRams; r++) begin
      idscp_seu_ctrl::bd_word[r].delete();
    end
    for (int unsigned i = 0; i < itcm_rows; i++) begin
      for (int unsigned l = 0; l < 2; l++) begin
        word_t a = idscp_pkg::ItcmBase + 8 * i + 4 * l;
        word_t d = value.exists(a) ? value[a] : '0;
        idscp_seu_ctrl::bd_word[l].push_back(idscp_seu_ctrl::tcm_code(d));
      end
    end
    for (int unsigned b = 0; b < 2; b++) begin
      for (int unsigned i = 0; i < bank_words; i++) begin
        word_t a = idscp_pkg::DtcmBase + b * (env.cfg.dtcm_bytes / 2) + 4 * i;
        word_t d = value.exists(a) ? value[a] : '0;
        idscp_seu_ctrl::bd_word[2+b].push_back(idscp_seu_ctrl::tcm_code(d));
      end
    end
    image_ready = 1'b1;
  endfunction

  // Reset at a fixed phase of clk_aon and clk_core (the environment's reset draws its delays),
  // so that every run of a simulation and of the campaign sees the same clock relation.
  task seu_reset();
    env.sys.boot_addr = BootAddr;
    env.sys.boot_hold = 1'b1;
    env.sys.test_en   = 1'b0;
    @(posedge env.sys.clk_aon);
    env.sys.rst_core_n = 1'b0;
    env.sys.rst_aon_n  = 1'b0;
    repeat (ResetCycles) @(posedge env.sys.clk_aon);
    #(AonRelease);
    env.sys.rst_aon_n = 1'b1;
    #(CoreRelease - AonRelease);
    env.sys.rst_core_n = 1'b1;
  endtask

  // Boot through the AXI subordinate (init engine, image bursts), then the release write, started
  // at ReleasePhase of the clk_aon period; with compare, the back-door image is compared with the
  // TCMs before the release.
  task boot_full(bit compare);
    seu_reset();
    prepare_models();
    env.wait_cycles(5);
    load_tcm(cc_img);
    load_tcm(cmp_img);
    if (compare) begin
      idscp_seu_ctrl::bd_compare = 1'b1;
      idscp_seu_ctrl::bd_done = 1'b0;
      idscp_seu_ctrl::bd_req = 1'b1;
      wait (idscp_seu_ctrl::bd_done);
      if (idscp_seu_ctrl::bd_mismatches != 0) begin
        fail("backdoor", $sformatf(
             "%0d TCM words differ from the back-door image, first: %s",
             idscp_seu_ctrl::bd_mismatches,
             idscp_seu_ctrl::bd_first
             ));
      end
    end
    while (env.cycle() % AonRatio != ReleasePhase) env.wait_cycles(1);
    boot_start = env.cycle();
    boot_id = env.host.next_id;
    env.host.release_boot();
    release_cycle = env.cycle();
  endtask

  // Boot through the back door: the TCM words and the end of the init engine, then the release
  // write started at ReleasePhase with the golden run's AXI ID.
  task boot_backdoor();
    seu_reset();
    prepare_models();
    env.wait_cycles(2);
    idscp_seu_ctrl::bd_compare = 1'b0;
    idscp_seu_ctrl::bd_done = 1'b0;
    idscp_seu_ctrl::bd_req = 1'b1;
    wait (idscp_seu_ctrl::bd_done);
    env.wait_cycles(3);
    while (env.cycle() % AonRatio != ReleasePhase) env.wait_cycles(1);
    boot_start = env.cycle();
    env.host.next_id = boot_id;
    env.host.release_boot();
    release_cycle = env.cycle();
  endtask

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
  bit work_seen;
  longint unsigned work_cycle;

  // The control core's stores of its verdict and of SEU_SWEEP_GO (the end of the workload).
  task watch_retire();
    idscp_top_retire_item it;
    forever begin
      env.mon.out_mbx.get(it);
      if (it.r.hart == 0 && !it.r.trap && it.r.mem_valid && it.r.mem_write) begin
        if (it.r.mem_addr == CcStatus && !cc_seen) begin
          cc_seen  = 1'b1;
          cc_value = it.r.mem_wdata;
        end
        if (it.r.mem_addr == SeuSweepGo && it.r.mem_wdata == SeuSweepMagic && !work_seen) begin
          work_seen  = 1'b1;
          work_cycle = env.cycle();
        end
      end
    end
  endtask

  // One run: an injection at offset inj_cycle after the boot release when do_inj is set. In the
  // batch mode (a run without do_inj) the run copies itself at each job's cycle (fork_jobs); in
  // a copy the run goes on as the job's injection (child_job).
  task run_once(bit do_inj, inj_t inj, longint unsigned inj_cycle, longint unsigned limit,
                bit backdoor, output run_t r);
    idscp_axi_pkg::axi_resp_e resp;
    word_t v;
    bit injected;
    cc_seen   = 1'b0;
    cc_value  = '0;
    work_seen = 1'b0;
    idscp_seu_ctrl::clear();
    // The DUT's assertions, off since the previous run's upset, are on for this run's boot.
    idscp_seu_ctrl::asserts_on = 1'b1;
    wait (!idscp_seu_ctrl::asserts_on);
    if (backdoor) boot_backdoor();
    else boot_full(!do_inj && !batch && image_ready);
    if (do_inj) begin
      while (env.cycle() < release_cycle + inj_cycle) env.wait_cycles(1);
      idscp_seu_ctrl::request(inj.target, inj.bit_idx, inj.word, tgt_kind[inj.target] == "array");
      wait (idscp_seu_ctrl::done);
    end else if (batch) begin
      fork_jobs();
    end
    injected   = do_inj || (child_job >= 0);
    ckpt_next  = 0;
    stop_cycle = -1;
    while (!cc_seen && env.cycle() < release_cycle + limit) begin
      env.wait_cycles(1);
      if (ckpt_record) record_checkpoint();
      else if (injected && ckpt_next < ckpt_cycle.size()) begin
        match_checkpoint((child_job >= 0) ? jobs[child_job].cycle : inj_cycle);
      end
      if (stop_cycle >= 0 && early_stop) break;
    end
    if (stop_cycle >= 0 && early_stop) begin
      golden_rest(r);
      foreach (stop_irq[i]) idscp_seu_ctrl::irq_edges[i] = stop_irq[i];
      return;
    end
    r.cycles = env.cycle() - release_cycle;
    r.work   = work_seen ? work_cycle - release_cycle : 0;
    env.wait_cycles(drain_cycles);
    r.verdict = cc_value;
    env.host.read32(StatusVoter, r.voter, resp);
    env.host.read32(SeuSweepStatus, r.sweep, resp);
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
    if (stop_cycle >= 0) check_prediction(r);
    if (injected && idscp_seu_ctrl::watch) begin
      idscp_seu_ctrl::query = 1'b1;
      wait (!idscp_seu_ctrl::query);
    end
    // No upset is carried into the next run of this simulation.
    if (injected) begin
      idscp_seu_ctrl::restore = 1'b1;
      wait (!idscp_seu_ctrl::restore);
    end
  endtask

  function string run_s(run_t r);
    return $sformatf(
        "class %s, verdict 0x%0h, voter %0d, EMU records %0d, restarts %0d, sweep 0x%0h, %s %0d",
        r.cls.name(),
        r.verdict,
        r.voter,
        r.log[LogEmuRecords],
        r.log[LogRestarts],
        r.sweep,
        "cycles",
        r.cycles
    );
  endfunction

  // ------------------------------------------------------------------------------ early stop
  // Checkpoints (doc/seu.rst, Cost of a campaign): the golden run's state hash at a cycle near
  // each frame boundary (the first cycle from k * L/10 on, k = 1, 2, ..., up to the verdict, at
  // which the AXI memory has no transaction outstanding), with its interrupt edges so far. An
  // injection run whose hash at a checkpoint after its upset equals the golden run's, with its
  // array upset settled, is the golden run from there on: its results are the golden run's and
  // its counts are its own so far plus the golden run's from the checkpoint on (the golden run
  // has no EMU event). With +seu_early_stop=1 it stops there; otherwise it runs to its end and
  // its results must be those (check early_stop).
  longint unsigned ckpt_cycle[$];
  longint unsigned ckpt_hash[$];
  string ckpt_irq[$];
  int unsigned ckpt_next = 0;
  bit ckpt_record = 1'b0;
  bit early_stop = 1'b0;
  longint stop_cycle = -1;  // the checkpoint of the match, -1: none
  int unsigned stop_irq[idscp_seu_ctrl::MaxIrqLines];  // the counts the run must end with
  int unsigned stop_emu[idscp_seu_ctrl::NumSources];

  // Hash of the state of this cycle: the complex (at the falling edge) and the bench's part that
  // acts on the rest of the run (the external memory's contents and outstanding transactions,
  // the end of the workload seen).
  task state_hash(output longint unsigned h);
    idscp_seu_ctrl::hash_req = 1'b1;
    wait (!idscp_seu_ctrl::hash_req);
    h = idscp_seu_ctrl::hash_val;
    foreach (env.axi_mem.mem[a]) begin
      h = idscp_seu_ctrl::mix(h, 64'(a));
      h = idscp_seu_ctrl::mix(h, 64'(env.axi_mem.mem[a]));
    end
    h = idscp_seu_ctrl::mix(h, 64'(env.axi_mem.outstanding()));
    h = idscp_seu_ctrl::mix(h, work_seen ? 64'(work_cycle - release_cycle) : '1);
    h = idscp_seu_ctrl::mix(h, 64'(cc_seen));
  endtask

  task record_checkpoint();
    longint unsigned off = env.cycle() - release_cycle;
    longint unsigned flen = golden_work / SeuFrames;
    longint unsigned h;
    if (flen == 0 || off < (ckpt_next + 1) * flen || env.axi_mem.outstanding() != 0) return;
    state_hash(h);
    ckpt_cycle.push_back(off);
    ckpt_hash.push_back(h);
    ckpt_irq.push_back(irq_s(idscp_seu_ctrl::irq_edges));
    $display("SEU_CHECKPOINT cycle=%0d hash=%016h irq=%s", off, h, ckpt_irq[$]);
    ckpt_next = off / flen;
  endtask

  task match_checkpoint(longint unsigned inj_cycle);
    longint unsigned off = env.cycle() - release_cycle;
    longint unsigned h;
    int unsigned at_ckpt[idscp_seu_ctrl::MaxIrqLines];
    while (ckpt_next < ckpt_cycle.size() &&
           (ckpt_cycle[ckpt_next] <= inj_cycle + 1 || ckpt_cycle[ckpt_next] < off)) begin
      ckpt_next++;
    end
    if (ckpt_next >= ckpt_cycle.size() || off != ckpt_cycle[ckpt_next]) return;
    ckpt_next++;
    state_hash(h);
    if (!idscp_seu_ctrl::settled || h != ckpt_hash[ckpt_next-1]) return;
    stop_cycle = off;
    parse_edges(ckpt_irq[ckpt_next-1], at_ckpt);
    foreach (stop_irq[i]) stop_irq[i] = idscp_seu_ctrl::irq_edges[i] + golden_irq[i] - at_ckpt[i];
    foreach (stop_emu[s]) stop_emu[s] = idscp_seu_ctrl::emu_events[s];
    ckpt_next = ckpt_cycle.size();
  endtask

  // The rest of a run stopped at its checkpoint: the golden run's results (golden() requires
  // them: CLS_PASS, STATUS.VOTER 0, no record, no restart, a complete sweep) and the counts.
  function void golden_rest(output run_t r);
    r.cls = CLS_PASS;
    r.cc_ok = 1'b1;
    r.cmp_ok = 1'b1;
    r.verdict = 32'h1;
    r.voter = '0;
    r.sweep = GoldenSweep;
    foreach (r.log[i]) r.log[i] = '0;
    r.log[LogCcCrc] = lcg_crc(SeuCcSeed, SeuCcBytes);
    r.work = golden_work;
    r.cycles = golden_cycles;
  endfunction

  // A run that matched a checkpoint and ran to its end must end as golden_rest() says.
  function void check_prediction(run_t r);
    run_t g;
    bit   same = 1'b1;
    golden_rest(g);
    foreach (stop_irq[i]) same &= idscp_seu_ctrl::irq_edges[i] == stop_irq[i];
    foreach (stop_emu[s]) same &= idscp_seu_ctrl::emu_events[s] == stop_emu[s];
    foreach (g.log[i]) same &= r.log[i] == g.log[i];
    same &= r.cls == g.cls && r.voter == g.voter && r.sweep == g.sweep && r.work == g.work &&
        r.cycles == g.cycles;
    if (!same) begin
      fail("early_stop", $sformatf(
           "the run matched the golden run at cycle %0d and then differed: %s, work %0d, irq %s",
           stop_cycle,
           run_s(
               r
           ),
           r.work,
           irq_s(
               idscp_seu_ctrl::irq_edges
           )
           ));
    end
  endfunction

  // The golden checkpoints of a campaign (+seu_checkpoints=<file>: lines "cycle hash irq").
  function void read_checkpoints(string path);
    int fd = $fopen(path, "r");
    string line;
    if (fd == 0) idscp_report::fatal(name, {"check injector: missing checkpoint file ", path});
    if (!idscp_seu_ctrl::hash_on) begin
      idscp_report::fatal(name, "check injector: checkpoints given to a bench without state hash");
    end
    // The memory agent's state outside the hash is its random choices: none may be on.
    if (env.axi_mem.ar_bp_pct != 0 || env.axi_mem.aw_bp_pct != 0 || env.axi_mem.w_bp_pct != 0 ||
        env.axi_mem.r_gap_pct != 0 || env.axi_mem.out_of_order ||
        env.axi_mem.rd_lat_min != env.axi_mem.rd_lat_max ||
        env.axi_mem.wr_lat_min != env.axi_mem.wr_lat_max) begin
      idscp_report::fatal(name, "check injector: checkpoints with random AXI memory timing");
    end
    while ($fgets(
        line, fd
    )) begin
      longint unsigned c, h;
      string irq;
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%d %h %s", c, h, irq) != 3) begin
        idscp_report::fatal(name, {"check injector: unparsed checkpoint line: ", line});
      end
      ckpt_cycle.push_back(c);
      ckpt_hash.push_back(h);
      ckpt_irq.push_back(irq);
    end
    $fclose(fd);
  endfunction

  // The golden run through the AXI subordinate (with the back-door image compare), then, for
  // injections through the back door, the same run booted through it: both must pass with
  // equal lengths.
  task golden();
    run_t r;
    run_t rb;
    inj_t none;
    build_image();
    run_once(1'b0, none, 0, GoldenLimit, 1'b0, r);
    golden_work   = r.work;
    golden_cycles = r.cycles;
    foreach (golden_irq[i]) golden_irq[i] = idscp_seu_ctrl::irq_edges[i];
    if (r.cls != CLS_PASS || r.voter != 0 || r.log[LogEmuRecords] != 0 || r.work == 0 ||
        r.sweep != GoldenSweep) begin
      fail("golden", {"golden run: ", run_s(r)});
    end
    foreach (idscp_seu_ctrl::emu_events[s]) begin
      if (idscp_seu_ctrl::emu_events[s] != 0) begin
        fail("golden", $sformatf(
             "golden run: %0d EMU events of source %0d", idscp_seu_ctrl::emu_events[s], s));
      end
    end
    if (cheap) begin
      run_once(1'b0, none, 0, GoldenLimit, 1'b1, rb);
      if (rb.cls != r.cls || rb.work != r.work || rb.cycles != r.cycles || rb.sweep != r.sweep ||
          rb.log[LogEmuRecords] != r.log[LogEmuRecords]) begin
        fail("backdoor", $sformatf(
             "golden run through the back door: %s, work %0d; %s %0d",
             run_s(
                 rb
             ),
             rb.work,
             "through the AXI subordinate: work",
             r.work
             ));
      end
    end
    $display("SEU_GOLDEN work=%0d cycles=%0d class=%s voter=%0d emu_records=%0d restarts=%0d %s",
             r.work, r.cycles, r.cls.name(), r.voter, r.log[LogEmuRecords], r.log[LogRestarts],
             $sformatf("sweep=0x%0h boot_id=%0d irq=%s", r.sweep, boot_id, irq_s(golden_irq)));
  endtask

  // Interrupt edges as "<line>:<edges>,..." (lines with edges only; "none" when there are none).
  function string irq_s(int unsigned edges[idscp_seu_ctrl::MaxIrqLines]);
    string out = "";
    for (int unsigned i = 0; i < idscp_seu_ctrl::irq_lines; i++) begin
      if (edges[i] == 0) continue;
      if (out != "") out = {out, ","};
      out = {out, $sformatf("%0d:%0d", i, edges[i])};
    end
    return (out == "") ? "none" : out;
  endfunction

  // The golden run's interrupt edges from irq_s() form (+seu_golden_irq of the campaign runner).
  function void parse_irq(string text);
    parse_edges(text, golden_irq);
  endfunction

  function void parse_edges(string text, output int unsigned edges[idscp_seu_ctrl::MaxIrqLines]);
    int unsigned line = 0;
    int unsigned value = 0;
    bit in_value = 1'b0;
    foreach (edges[i]) edges[i] = 0;
    if (text == "none") return;
    for (int i = 0; i <= text.len(); i++) begin
      byte c = (i < text.len()) ? text[i] : 8'h2C;
      if (c >= "0" && c <= "9") begin
        value = value * 10 + int'(c - "0");
      end else if (c == ":" && !in_value) begin
        line = value;
        value = 0;
        in_value = 1'b1;
      end else if (c == "," && in_value && line < idscp_seu_ctrl::MaxIrqLines) begin
        edges[line] = value;
        value = 0;
        in_value = 1'b0;
      end else begin
        idscp_report::fatal(name, {"check injector: cannot parse interrupt edges ", text});
      end
    end
  endfunction

  // Supervision unit (index of SupPrefix) that holds a target path, -1 for none.
  function int sup_unit(string path);
    foreach (SupPrefix[u]) begin
      string p = SupPrefix[u];
      if (path.len() >= p.len() && path.substr(0, p.len() - 1) == p) return u;
    end
    return -1;
  endfunction

  // A copy (copy_a_q, copy_b_q or copy_c_q) of an idscp_tmr_reg.
  function bit is_copy(string path);
    int n = path.len();
    if (n < 9) return 1'b0;
    return path.substr(n - 9, n - 1) inside {".copy_a_q", ".copy_b_q", ".copy_c_q"};
  endfunction

  // Pass rule of a supervision-unit upset against the golden run (doc/seu.rst, "What failure
  // means per core"). Returns "ok" or the broken rules, comma separated: result (any class but
  // CLS_PASS: a changed result, a watchdog restart or a hang), emu_event (an event at the EMU's
  // intake other than the upset unit's voter event; the golden run has none), emu_record (the
  // records the firmware read: exactly the voter's source, at least one and at most one per
  // voter event when the voter fired, none otherwise), irq (rising edges of a hart's interrupt
  // line or of the watchdog's reset request other than the golden run's; the control core's EMU
  // line may rise once more per voter record). voter_miss: an upset of a copy without a voter
  // event of its unit.
  function string sup_rules(string path, run_t r, output bit voter_miss);
    int u = sup_unit(path);
    bit copy = is_copy(path);
    int vsrc = (u >= 0 && copy) ? int'(SupVoterSrc[u]) : -1;
    int unsigned voter_events = (vsrc >= 0) ? idscp_seu_ctrl::emu_events[vsrc] : 0;
    word_t want_sources = (voter_events != 0) ? (word_t'(1) << vsrc) : '0;
    word_t records = r.log[LogEmuRecords];
    bit bad_event = 1'b0;
    bit bad_irq = 1'b0;
    string why = "";
    if (r.cls != CLS_PASS) why = {why, ",result"};
    foreach (idscp_seu_ctrl::emu_events[s]) begin
      if (s != vsrc && idscp_seu_ctrl::emu_events[s] != 0) bad_event = 1'b1;
    end
    if (bad_event) why = {why, ",emu_event"};
    if (r.log[LogEmuSources] != want_sources || records > voter_events ||
        (voter_events != 0 && records == 0)) begin
      why = {why, ",emu_record"};
    end
    for (int unsigned i = 0; i < idscp_seu_ctrl::irq_lines; i++) begin
      int unsigned n = idscp_seu_ctrl::irq_edges[i];
      int unsigned g = golden_irq[i];
      if (i == CcEmuLine) bad_irq |= (n < g) || (n > g + records);
      else bad_irq |= (n != g);
    end
    if (bad_irq) why = {why, ",irq"};
    voter_miss = copy && (voter_events == 0);
    return (why == "") ? "ok" : why.substr(1, why.len() - 1);
  endfunction

  // Class of an array upset (doc/seu.rst, "Classification of an array upset") and, for an
  // overwritten one, its write (written): "run", a write in the run; "fill", a bit of a cache
  // line that is invalid at the end and has not been valid since it was last invalid without
  // the bit written (the fill that makes it valid writes the bit before any check can read it).
  function string arr_class(int unsigned src, output string written);
    written = "-";
    if (idscp_seu_ctrl::emu_events[src] != 0) return "logged";
    if (idscp_seu_ctrl::checked) return "not_logged";
    written = "run";
    if (idscp_seu_ctrl::overwritten) return "overwritten";
    written = "fill";
    if (!idscp_seu_ctrl::line_valid && !idscp_seu_ctrl::fill_unwritten) return "overwritten";
    written = "-";
    return "not_read";
  endfunction

  // Hang limit of an injection run.
  function longint unsigned inj_limit();
    return HangFactor * golden_cycles + RecoveryCycles;
  endfunction

  // One injection in a run of its own and its SEU_RESULT line.
  task inject_one(inj_t inj, int unsigned frame, longint unsigned off);
    run_t r;
    if (!tgt_kind.exists(inj.target)) begin
      fail("injector", $sformatf("target %0d not in the target list", inj.target));
      return;
    end
    run_once(1'b1, inj, off, inj_limit(), cheap, r);
    report_injection(inj, frame, off, r);
  endtask

  // Classification of an injection's run r and its SEU_RESULT line.
  function void report_injection(inj_t inj, int unsigned frame, longint unsigned off, run_t r);
    string arr = "-";
    string written = "-";
    string cc_change = "-";
    string first_check = "-";
    string sup = "-";
    string sup_voter = "-";
    bit sup_voter_miss = 1'b0;
    string line;
    string boot_s = "backdoor";
    string method_s = "fresh";
    int unsigned src = tgt_src[inj.target];
    bit is_array = tgt_kind[inj.target] == "array";
    if (!idscp_seu_ctrl::found) begin
      fail("injector", $sformatf("target %0d unknown to the injector", inj.target));
    end
    if (is_array) arr = arr_class(src, written);
    // Separate assignments: a string ?: of literals is padded to its longest operand.
    if (!cheap) boot_s = "full";
    if (child_job >= 0) method_s = "fork";
    // The phase of the first check: the workload, or the sweep after it.
    if (idscp_seu_ctrl::checked) begin
      first_check = (off + idscp_seu_ctrl::check_cycle - idscp_seu_ctrl::upset_cycle >= r.work) ?
          "sweep" : "workload";
    end
    if (inj.group == "ctrl") cc_change = (r.cls == CLS_PASS) ? "no" : "yes";
    if (inj.group == "sup") begin
      sup = sup_rules(tgt_path[inj.target], r, sup_voter_miss);
      // Separate assignments: a string ?: of literals is padded to its longest operand.
      if (sup_voter_miss) sup_voter = "missed";
      else sup_voter = "ok";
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
          " class=%s cc_change=%s voter=%0d restarts=%0d sweep=0x%0h",
          r.cls.name(),
          cc_change,
          r.voter,
          r.log[LogRestarts],
          r.sweep
      )
    };
    line = {
      line,
      $sformatf(
          " array=%s written=%s first_check=%s checks=%0d check_cycle=%0d write_cycle=%0d emu=%0d",
          arr,
          written,
          first_check,
          idscp_seu_ctrl::checks,
          idscp_seu_ctrl::checked ? idscp_seu_ctrl::check_cycle - idscp_seu_ctrl::upset_cycle : -1,
          idscp_seu_ctrl::overwritten ?
              idscp_seu_ctrl::write_cycle - idscp_seu_ctrl::upset_cycle : -1,
          idscp_seu_ctrl::emu_events[src]
      )
    };
    line = {
      line,
      $sformatf(
          " sup=%s sup_voter=%s irq=%s stop=%s",
          sup,
          sup_voter,
          irq_s(
              idscp_seu_ctrl::irq_edges
          ),
          (stop_cycle >= 0) ? $sformatf(
              "%0d", stop_cycle
          ) : "-"
      )
    };
    line = {
      line,
      $sformatf(
          " work=%0d cycles=%0d boot=%s method=%s path=%s",
          r.work,
          r.cycles,
          boot_s,
          method_s,
          tgt_path[inj.target]
      )
    };
    $display("%s", line);
    if (inj.group == "ctrl") begin
      if (r.cls != CLS_PASS) begin
        num_fail++;
        fail("ctrl_result", $sformatf(
             "upset of target %0d bit %0d changed a result: %s", inj.target, inj.bit_idx, run_s(r)
             ));
      end
      if (r.voter == 0) begin
        num_fail++;
        fail("ctrl_voter", $sformatf(
             "upset of target %0d bit %0d not counted by the voter", inj.target, inj.bit_idx));
      end
    end
    if (sup != "-" && sup != "ok") begin
      num_fail++;
      fail("sup_result", $sformatf(
           "upset of %s bit %0d broke the supervision rules (%s): %s, EMU sources 0x%0h",
           tgt_path[inj.target],
           inj.bit_idx,
           sup,
           run_s(
               r
           ),
           r.log[LogEmuSources]
           ));
    end
    if (sup_voter_miss) begin
      num_fail++;
      fail("sup_voter", $sformatf(
           "upset of %s bit %0d: no voter event of its unit", tgt_path[inj.target], inj.bit_idx));
    end
    if (arr == "not_logged") begin
      num_fail++;
      fail("array_logged", $sformatf(
           "upset of %s word %0d bit %0d examined by its check (read %0d cycles after it) and %s",
           tgt_path[inj.target],
           inj.word,
           inj.bit_idx,
           idscp_seu_ctrl::check_cycle - idscp_seu_ctrl::upset_cycle,
           "not logged"
           ));
    end
    if (arr == "not_read") begin
      num_fail++;
      fail("array_swept", $sformatf(
           "upset of %s word %0d bit %0d neither examined nor overwritten (%s)",
           tgt_path[inj.target],
           inj.word,
           inj.bit_idx,
           $sformatf(
               "sweep 0x%0h, line valid at the end %0d, made valid without the write %0d",
               r.sweep,
               idscp_seu_ctrl::line_valid,
               idscp_seu_ctrl::fill_unwritten
           )
           ));
    end
  endfunction

  // Cycle of frame f: a fixed-seed uniform offset inside the f-th of SeuFrames equal frames of
  // the workload.
  function longint unsigned frame_cycle(int unsigned f);
    longint unsigned len = golden_work / SeuFrames;
    return f * len + ($urandom % (len == 0 ? 1 : len));
  endfunction

  // The sample of this test: <seu_dir>/sample_<kind>.txt.
  task run_sample(string kind);
    inj_t rows[$];
    inj_t inj;
    int fd;
    string line;
    string group;
    int unsigned target, bit_idx, word;
    int frame;
    string path = {seu_dir, "/sample_", kind, ".txt"};
    fd = $fopen(path, "r");
    if (fd == 0) idscp_report::fatal(name, {"check injector: sample file missing: ", path});
    while ($fgets(
        line, fd
    )) begin
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%s %d %d %d", inj.group, inj.target, inj.bit_idx, inj.word) != 4) begin
        fail("injector", {"unparsed sample line: ", line});
        continue;
      end
      if ($sscanf(line, "%s %d %d %d %d", group, target, bit_idx, word, frame) != 5) frame = -1;
      if (frame >= int'(SeuFrames)) fail("injector", {"frame out of range: ", line});
      inj.frame = frame;
      rows.push_back(inj);
    end
    $fclose(fd);
    if (rows.size() == 0) fail("injector", {"no injection in ", path});
    golden();
    foreach (rows[k]) begin
      int unsigned frame = (rows[k].frame >= 0) ? rows[k].frame : (k * SeuFrames) / rows.size();
      inject_one(rows[k], frame, frame_cycle(frame));
    end
    idscp_report::info(name, $sformatf("%0d injections, %0d failing", rows.size(), num_fail));
  endtask

  // The golden run's parameters of a campaign injection (plusargs of the header).
  task campaign_params();
    string irq;
    if (!$value$plusargs("seu_run_cycles=%d", golden_work))
      idscp_report::fatal(name, "+seu_run_cycles=<n> missing");
    if (!$value$plusargs("seu_total_cycles=%d", golden_cycles))
      idscp_report::fatal(name, "+seu_total_cycles=<n> missing");
    if (!$value$plusargs("seu_golden_irq=%s", irq))
      idscp_report::fatal(name, "+seu_golden_irq missing");
    parse_irq(irq);
    if ($value$plusargs("seu_checkpoints=%s", irq)) read_checkpoints(irq);
    early_stop = $test$plusargs("seu_early_stop=1");
    if (cheap) begin
      if (!$value$plusargs("seu_boot_id=%d", boot_id))
        idscp_report::fatal(name, "+seu_boot_id missing");
      build_image();
    end
  endtask

  // One injection of the campaign runner in a run of its own (plusargs of the header).
  task run_campaign_injection();
    inj_t inj;
    int unsigned target;
    int unsigned arg;
    int unsigned frame;
    longint unsigned cyc;
    string group;
    inj.target = $value$plusargs("seu_target=%d", target) ? target : 0;
    if (!$value$plusargs("seu_group=%s", group)) group = "";
    inj.group = group;
    inj.bit_idx = $value$plusargs("seu_bit=%d", arg) ? arg : 0;
    inj.word = $value$plusargs("seu_word=%d", arg) ? arg : 0;
    if (!$value$plusargs("seu_frame=%d", frame)) frame = 0;
    if (!$value$plusargs("seu_cycle=%d", cyc)) idscp_report::fatal(name, "+seu_cycle missing");
    campaign_params();
    inject_one(inj, frame, cyc);
  endtask

  // The golden run's checkpoints (+seu_record and the golden parameters): the run of an
  // injection without its upset, in a simulation of its own (the state of a run that follows
  // another in one simulation differs in what the reset does not clear: the caches' and the
  // register files' words, the flops without reset), which must be the golden run.
  task run_campaign_record();
    run_t r;
    inj_t none;
    campaign_params();
    if (!idscp_seu_ctrl::hash_on) idscp_report::fatal(name, "check golden: no state hash");
    ckpt_record = 1'b1;
    run_once(1'b0, none, 0, inj_limit(), cheap, r);
    ckpt_record = 1'b0;
    if (r.cls != CLS_PASS || r.work != golden_work || r.cycles != golden_cycles ||
        r.sweep != GoldenSweep || ckpt_cycle.size() == 0) begin
      fail("golden", $sformatf(
           "the checkpoint run is not the golden run: %s, work %0d, %0d checkpoints",
           run_s(
               r
           ),
           r.work,
           ckpt_cycle.size()
           ));
    end
  endtask

  // ------------------------------------------------------------------------------ batch mode
  // +seu_batch=<file>: one golden run that is copied (idscp_seu_fork) at the cycle of each
  // injection of the file; the copy performs the injection and goes on as the injection's run,
  // so that the workload before the upset is simulated once for all injections instead of once
  // for each. The copy's state at the upset is that of a run of its own (the runs are
  // deterministic from the reset to the upset; checked by the runner's --compare against runs
  // of their own). Lines of the file, in cycle order: key group target bit word frame cycle log.
  // At most +seu_jobs=<n> copies run at a time (the original waits for one to end), each ended
  // after +seu_job_timeout=<s> seconds; each copy's end is printed as an SEU_CHILD line with its
  // status. The original's run must then be the golden run (check batch).
  typedef struct {
    string key;
    inj_t inj;
    int unsigned frame;
    longint unsigned cycle;
    string log;
  } job_t;
  job_t jobs[$];
  bit batch = 1'b0;
  int child_job = -1;  // in a copy: its job
  int unsigned jobs_max = 2;
  int unsigned job_timeout = 900;
  int unsigned running = 0;
  string pid_key[int];

  function void read_batch(string path);
    int fd = $fopen(path, "r");
    string line;
    if (fd == 0) idscp_report::fatal(name, {"check injector: missing batch file ", path});
    while ($fgets(
        line, fd
    )) begin
      job_t j;
      string key, group, log;
      int unsigned target, bit_idx, word, frame;
      longint unsigned cyc;
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(
              line, "%s %s %d %d %d %d %d %s", key, group, target, bit_idx, word, frame, cyc, log
          ) != 8) begin
        idscp_report::fatal(name, {"check injector: unparsed batch line: ", line});
      end
      if (jobs.size() != 0 && cyc < jobs[$].cycle) begin
        idscp_report::fatal(name, {"check injector: batch line out of cycle order: ", line});
      end
      if (!tgt_kind.exists(target)) begin
        idscp_report::fatal(name, $sformatf(
                            "check injector: target %0d not in the target list", target));
      end
      j.key = key;
      j.inj.group = group;
      j.inj.target = target;
      j.inj.bit_idx = bit_idx;
      j.inj.word = word;
      j.inj.frame = int'(frame);
      j.frame = frame;
      j.cycle = cyc;
      j.log = log;
      jobs.push_back(j);
    end
    $fclose(fd);
    if (jobs.size() == 0) idscp_report::fatal(name, {"check injector: no job in ", path});
  endfunction

  // Waits for one copy to end (block) or collects those that have ended, and prints their ends.
  function void reap(bit block);
    int status;
    int pid;
    do begin
      pid = idscp_seu_reap(int'(block), status);
      if (pid > 0) begin
        $display("SEU_CHILD key=%s pid=%0d status=%0d", pid_key.exists(pid) ? pid_key[pid] : "?",
                 pid, status);
        if (pid_key.exists(pid)) pid_key.delete(pid);
        if (running != 0) running--;
        block = 1'b0;
      end
    end while (pid > 0);
  endfunction

  // In the original run: a copy at each job's cycle. Returns in a copy with child_job set, after
  // its upset.
  task fork_jobs();
    foreach (jobs[i]) begin
      int pid;
      while (env.cycle() < release_cycle + jobs[i].cycle) env.wait_cycles(1);
      // No copy may inherit a failure of the original (its log would not show it).
      if (idscp_report::failed()) begin
        idscp_report::fatal(name, $sformatf("check batch: failure before job %s", jobs[i].key));
      end
      while (running >= jobs_max) reap(1'b1);
      pid = idscp_seu_fork(jobs[i].log, int'(job_timeout));
      if (pid == 0) begin
        child_job = i;
        pid_key.delete();
        running = 0;
        idscp_seu_ctrl::request(jobs[i].inj.target, jobs[i].inj.bit_idx, jobs[i].inj.word,
                                tgt_kind[jobs[i].inj.target] == "array");
        wait (idscp_seu_ctrl::done);
        return;
      end
      if (pid < 0) idscp_report::fatal(name, {"check batch: no copy for job ", jobs[i].key});
      pid_key[pid] = jobs[i].key;
      running++;
    end
  endtask

  task run_campaign_batch(string path);
    run_t r;
    inj_t none;
    int unsigned arg;
    if ($value$plusargs("seu_jobs=%d", arg)) jobs_max = (arg == 0) ? 1 : arg;
    if ($value$plusargs("seu_job_timeout=%d", arg)) job_timeout = arg;
    read_batch(path);
    campaign_params();
    batch = 1'b1;
    run_once(1'b0, none, 0, inj_limit(), cheap, r);
    if (child_job >= 0) begin
      job_t j = jobs[child_job];
      report_injection(j.inj, j.frame, j.cycle, r);
      return;
    end
    while (running != 0) reap(1'b1);
    reap(1'b0);
    if (r.cls != CLS_PASS || r.work != golden_work || r.cycles != golden_cycles ||
        r.sweep != GoldenSweep) begin
      fail("batch", $sformatf(
           "the batch's own run is not the golden run: %s, work %0d (golden: work %0d, %s %0d)",
           run_s(
               r
           ),
           r.work,
           golden_work,
           "cycles",
           golden_cycles
           ));
    end
    idscp_report::info(name, $sformatf("batch of %0d injections", jobs.size()));
  endtask

  virtual task run();
    string boot;
    configure();
    void'($value$plusargs("seu_dir=%s", seu_dir));
    load_files();
    read_targets();
    start_agents();
    if ($value$plusargs("seu_boot=%s", boot)) begin
      if (boot == "full") cheap = 1'b0;
      else if (boot != "backdoor") idscp_report::fatal(name, {"unknown +seu_boot=", boot});
    end
    if (name == "top_seu_ctrl") begin
      run_sample("ctrl");
    end else if (name == "top_seu_sup") begin
      run_sample("sup");
    end else if (name == "top_seu_array") begin
      run_sample("array");
    end else if ($value$plusargs("seu_batch=%s", boot)) begin
      run_campaign_batch(boot);
    end else if ($test$plusargs("seu_target=")) begin
      // Before the golden mode: $test$plusargs matches a prefix, and +seu_golden_irq of an
      // injection starts with "seu_golden".
      run_campaign_injection();
    end else if ($test$plusargs("seu_record")) begin
      run_campaign_record();
    end else if ($test$plusargs("seu_golden")) begin
      golden();
    end else begin
      idscp_report::fatal(name, "no mode: +seu_golden, +seu_record, +seu_target=, +seu_batch=");
    end
  endtask

  virtual function void report();
  endfunction

endclass
