// idscp_top_restart_unc_test: a run-controller restart of a hart whose uncached load is not
// answered (server-main and bring-up; firmware restart_unc_cc, compute program restart_unc_cmp
// on hart 1 from the ITCM, constants of restart_unc_test.h). Segment 9 is device memory open to
// the compute harts; the AXI memory agent holds 0x90F0_0000 as a silent range (reads accepted,
// never answered). Hart 1 runs `li x8, 0x90F00000; lw x9, 0(x8)`; this class sees the load's
// AR and writes the go word GoDelay cycles later, so that the control core writes
// RESTART_PC[1] (the new program) and RESTART bit 1 about RestartGap cycles after the AR (the
// run controller's quiesce_req rises in the cycle after the RESTART write: checked within
// RestartGapMin..RestartGapMax). The new program's first access is a load of INTC
// T_THRESHOLD[1]; each iteration then writes the fast-page HEARTBEAT, makes an AMOADD.W in the
// DTCM and loads an answered device word (restart_unc_cmp.S). Four phases, each from a reset:
// AXI response TIMEOUT 0 (off, a legal setting: AXI chapter) and 3,000, each with the silent
// subordinate never answering and with a late answer (the marker value Marker, released when
// the new program's own device load goes out, so that both responses are on their way
// together, or ReleaseLimit cycles after the restart pulse). With TIMEOUT 3,000 the new program
// runs until TimeoutMargin cycles past the old load's time-out.
// Checks, per phase:
// * the new program's records follow each other within RecGap cycles, the first within
//   WalkCycles + RecGap of the restart pulse (the 31-cycle register walk of the pipeline
//   chapter, then a fetch from the ITCM); a longer wait is reported when it happens. RecGap = 64
//   is about twice the longest of the chapters' sums for one access of the loop, counted from
//   the retire of the instruction before it (cycle r; the access is in W at r + 1, parks and is
//   committed, and its port's output register presents it at r + 2, D-cache chapter; its
//   completion leaves lsu_cpl from a flop and passes X, M and W, about 4 cycles): register bus
//   r + 2 + 4 (fabric latency for a block that answers in the next cycle, register-bus chapter),
//   about r + 10; fast page answered in the next cycle (context-queue chapter), about r + 7; the
//   DTCM AMO waits at most L + 3 = 19 cycles for the compute data port behind the control core's
//   DTCM polls (TCM chapter, L = 16 the reset value of STARVE) and is answered at g + 2, about
//   r + 27; the device load accepted by the AXI manager within 9 waiting cycles, its AR 2 cycles
//   later, the agent's R beat 2 cycles after the AR and delivered 2 cycles after it arrives (AXI
//   chapter), about r + 21. None of them waits for another access of the hart; the old load's
//   time-out (3,000 cycles) or its late answer is no bound of the new program's accesses.
// * the values: the program checks T_THRESHOLD (RU_THRESH), each AMO's old value (the
//   iteration number) and the device word; no record of hart 1 after the restart writes the
//   marker into a register; the AMO word read through the subordinate equals the iteration
//   count; the firmware checks hart 1's heartbeat flag set by the new program's writes;
// * nothing waits for ever: the new program's exit word and the control core's verdict arrive
//   within DoneLimit cycles of the stop word (cycle watchdog), every record is compared with the
//   model.
class idscp_top_restart_unc_test extends idscp_top_sys_test;

  // restart_unc_test.h
  localparam word_t RuEntry = 32'h0000_0C00;
  localparam word_t RuNewEntry = 32'h0000_0C40;
  localparam axi_addr_t RuSilentAxi = 40'h00_90F0_0000;
  localparam axi_addr_t RuDevAxi = 40'h00_9000_0100;
  localparam word_t RuAmoWord = 32'h0010_0100;
  localparam word_t RuThreshAddr = 32'h0020_0228;
  localparam int unsigned AuxParam = 0;
  localparam int unsigned AuxGo = 1;
  localparam int unsigned AuxStop = 2;
  localparam int unsigned AuxIters = 3;
  localparam int unsigned AuxBad = 4;
  localparam int unsigned AuxEvent = 5;
  localparam int unsigned AuxFlags = 6;
  localparam word_t GoMagic = 32'h60AD_0001;
  localparam word_t Marker = 32'hBAD0_01D0;
  // Timing.
  localparam longint unsigned GoDelay = 60;
  localparam longint unsigned RestartGap = 80;
  localparam longint unsigned RestartGapMin = 70;
  localparam longint unsigned RestartGapMax = 100;
  localparam longint unsigned WalkCycles = 31;
  localparam longint unsigned RecGap = 64;
  localparam longint unsigned RunCycles = 1500;  // restart pulse to the stop word, at least
  localparam longint unsigned TimeoutMargin = 600;
  localparam longint unsigned ReleaseLimit = 2000;
  localparam longint unsigned ArLimit = 60000;  // boot release to the old load's AR
  localparam longint unsigned RestartLimit = 5000;  // go word to the restart pulse
  localparam longint unsigned DoneLimit = 4000;  // stop word to the exit word and the verdict

  typedef struct {
    int unsigned timeout;
    bit late;
  } phase_t;

  phase_t phases[$];
  phase_t cur;
  string what;
  // Per phase, from the watchers.
  longint unsigned ar_cycle;
  bit ar_seen;
  longint unsigned dev_ar_cycle;
  bit dev_ar_seen;
  longint unsigned release_cycle_late;
  longint unsigned restart_cycle;
  bit watching;
  bit new_done;
  longint unsigned first_new_cycle;
  word_t first_new_pc;
  bit first_acc_seen;
  longint unsigned first_acc_cycle;
  word_t first_acc_addr;
  longint unsigned last_new_cycle;
  longint unsigned max_gap;
  word_t max_gap_pc;
  int unsigned new_recs;
  int unsigned gap_errors;
  int unsigned marker_recs;

  function new(string name, idscp_top_env env);
    phase_t p;
    super.new(name, env);
    p.timeout = 0;
    p.late = 1'b0;
    phases.push_back(p);
    p.timeout = 3000;
    phases.push_back(p);
    p.timeout = 0;
    p.late = 1'b1;
    phases.push_back(p);
    p.timeout = 3000;
    phases.push_back(p);
  endfunction

  virtual function void configure();
    cc_prog   = "restart_unc_cc";
    cmp_prog  = "restart_unc_cmp";
    cmp_entry = RuEntry;
    hart_mask = 32'h2;
    env.axi_mem.add_silent(RuSilentAxi, 8);
  endfunction

  // The parameter word (the AXI TIMEOUT), before the control core runs.
  virtual task before_release();
    rc_host_mbox_write(this, AuxBase + 4 * AuxParam, word_t'(cur.timeout));
  endtask

  // The AR handshakes of the old load and of the new program's device load.
  task watch_ar();
    while (watching) begin
      @(env.axi_mem.vif.cb);
      if (!(env.axi_mem.vif.cb.ar_valid && env.axi_mem.vif.cb.ar_ready)) continue;
      if (env.axi_mem.vif.cb.ar.addr == RuSilentAxi && !ar_seen) begin
        ar_seen  = 1'b1;
        ar_cycle = env.cycle();
      end
      if (env.axi_mem.vif.cb.ar.addr == RuDevAxi && ar_seen && !dev_ar_seen) begin
        dev_ar_seen  = 1'b1;
        dev_ar_cycle = env.cycle();
      end
    end
  endtask

  // Hart 1's records from the restart pulse to the new program's exit word: gaps and marker.
  task watch_new();
    idscp_pkg::retire_t r;
    longint unsigned prev;
    longint unsigned c;
    wait_restart();
    prev = rc_probe_restart_cycle[1] + WalkCycles;
    while (watching && !new_done) begin
      @(env.mon.vif.cb);
      c = env.cycle();
      r = env.mon.vif.cb.cmp;
      if (env.mon.vif.cb.rst_n && r.valid === 1'b1 && r.hart == 1) begin
        if (new_recs == 0) begin
          first_new_cycle = c;
          first_new_pc = r.pc;
        end
        if (!first_acc_seen && r.mem_valid) begin
          first_acc_seen  = 1'b1;
          first_acc_cycle = c;
          first_acc_addr  = r.mem_addr;
        end
        new_recs++;
        if (c > prev && c - prev > max_gap) begin
          max_gap = c - prev;
          max_gap_pc = r.pc;
        end
        prev = c;
        last_new_cycle = c;
        if (!r.trap && r.rd_we && r.rd != 0 && r.rd_wdata == Marker && marker_recs++ == 0)
          idscp_report::error(name, $sformatf(
                              {
                                "%s: the old load's value 0x%08h reached x%0d of the new program ",
                                "(pc 0x%08h)"
                              },
                              what,
                              Marker,
                              r.rd,
                              r.pc
                              ));
        if (!r.trap && r.mem_valid && r.mem_write && r.mem_addr == ExitBase + 4) new_done = 1'b1;
      end else if (c > prev && c - prev > RecGap && gap_errors++ == 0) begin
        idscp_report::error(name, $sformatf(
                            {
                              "%s: hart 1 retired nothing for %0d cycles after its record at pc ",
                              "0x%08h (%0d records of the new program, restart pulse at ",
                              "cycle %0d), bound %0d"
                            },
                            what,
                            c - prev,
                            env.sb.last_rec[1].pc,
                            new_recs,
                            rc_probe_restart_cycle[1],
                            RecGap
                            ));
      end
    end
  endtask

  task wait_restart();
    while (watching && rc_probe_restarts[1] == 0) env.wait_cycles(1);
  endtask

  // Late variant: the old load is answered with the marker once the new program's device load
  // has gone out (or ReleaseLimit cycles after the restart pulse).
  task late_answer();
    longint unsigned limit;
    wait_restart();
    limit = rc_probe_restart_cycle[1] + ReleaseLimit;
    while (watching && !dev_ar_seen && env.cycle() < limit) env.wait_cycles(1);
    if (!watching) return;
    for (int i = 0; i < 8; i++)
      env.axi_mem.write_byte(RuSilentAxi + i, 8'(Marker >> (8 * (i % 4))));
    release_cycle_late = env.cycle();
    void'(idscp_report::check(
        env.axi_mem.release_silent(
            RuSilentAxi, 8, 1
        ) == 1,
        name,
        $sformatf(
            "%s: the old load was not held by the silent subordinate at its release", what)
    ));
  endtask

  task run_phase(phase_t p);
    longint unsigned deadline;
    longint unsigned stop_at;
    word_t iters;
    word_t v;
    cur = p;
    if (p.late) what = $sformatf("TIMEOUT %0d, late answer", p.timeout);
    else what = $sformatf("TIMEOUT %0d, never answered", p.timeout);
    ar_seen = 1'b0;
    dev_ar_seen = 1'b0;
    release_cycle_late = 0;
    restart_cycle = 0;
    new_done = 1'b0;
    first_new_cycle = 0;
    first_new_pc = '0;
    first_acc_seen = 1'b0;
    first_acc_cycle = 0;
    first_acc_addr = '0;
    last_new_cycle = 0;
    max_gap = 0;
    max_gap_pc = '0;
    new_recs = 0;
    gap_errors = 0;
    marker_recs = 0;
    rc_probe_clear();
    reset_and_boot();
    watching = 1'b1;
    fork
      watch_ar();
      watch_new();
    join_none
    if (p.late) begin
      fork
        late_answer();
      join_none
    end
    deadline = env.cycle() + ArLimit;
    while (!ar_seen && env.cycle() < deadline) env.wait_cycles(1);
    if (!ar_seen) begin
      idscp_report::error(name, $sformatf("%s: the old load's AR never came", what));
      watching = 1'b0;
      return;
    end
    while (env.cycle() < ar_cycle + GoDelay) env.wait_cycles(1);
    rc_host_mbox_write(this, AuxBase + 4 * AuxGo, GoMagic);
    deadline = env.cycle() + RestartLimit;
    while (rc_probe_restarts[1] == 0 && env.cycle() < deadline) env.wait_cycles(1);
    if (rc_probe_restarts[1] == 0) begin
      idscp_report::error(name, $sformatf("%s: no restart pulse of hart 1", what));
      watching = 1'b0;
      return;
    end
    restart_cycle = rc_probe_restart_cycle[1];
    $display("%s: old load's AR at cycle %0d, RESTART write %0d cycles later, restart pulse %0d",
             what, ar_cycle, rc_probe_qreq_cycle[1] - 1 - ar_cycle, restart_cycle);
    void'(idscp_report::check(
        rc_probe_qreq_cycle[1] - 1 - ar_cycle inside {[RestartGapMin : RestartGapMax]},
        name,
        $sformatf(
            "%s: RESTART written %0d cycles after the old load's AR, expected %0d to %0d",
            what,
            rc_probe_qreq_cycle[1] - 1 - ar_cycle,
            RestartGapMin,
            RestartGapMax)
    ));
    stop_at = restart_cycle + RunCycles;
    if (p.timeout != 0 && ar_cycle + p.timeout + TimeoutMargin > stop_at)
      stop_at = ar_cycle + p.timeout + TimeoutMargin;
    while (env.cycle() < stop_at) env.wait_cycles(1);
    rc_host_mbox_write(this, AuxBase + 4 * AuxStop, 32'h1);
    deadline = env.cycle() + DoneLimit;
    while (!(new_done && env.sb.cc_status_seen) && env.cycle() < deadline) env.wait_cycles(1);
    env.wait_cycles(drain_cycles);
    watching = 1'b0;
    void'(idscp_report::check(
        new_done && env.sb.cc_status_seen,
        name,
        $sformatf(
            {
              "%s: watchdog: %0d cycles after the stop word, new program's exit %0d, ",
              "control-core verdict %0d (hart 1 at pc 0x%08h)"
            },
            what,
            DoneLimit,
            new_done,
            env.sb.cc_status_seen,
            env.sb.last_rec[1].pc)
    ));
    void'(idscp_report::check(
        env.sb.cc_status_value == CcPass,
        name,
        $sformatf(
            "%s: control-core verdict 0x%0h (1 = pass; (check << 1) | 1)",
            what,
            env.sb.cc_status_value)
    ));
    void'(idscp_report::check(
        env.sb.tohost_value[1] == 32'h1,
        name,
        $sformatf(
            "%s: new program's exit word 0x%0h (1 = pass; (code << 1) | 1)",
            what,
            env.sb.tohost_value[1])
    ));
    read_word(AuxBase + 4 * AuxIters, iters);
    read_word(RuAmoWord, v);
    void'(idscp_report::check(
        iters != 0 && v == iters,
        name,
        $sformatf(
            "%s: %0d iterations of the new program, AMO word %0d", what, iters, v)
    ));
    read_word(AuxBase + 4 * AuxBad, v);
    void'(idscp_report::check(
        v == 0, name, $sformatf("%s: the new program's first wrong value 0x%08h", what, v)
    ));
    if (p.late) begin
      void'(idscp_report::check(
          dev_ar_seen && release_cycle_late >= dev_ar_cycle,
          name,
          $sformatf(
              "%s: late answer released at cycle %0d, the new program's device load at %0d (%0d)",
              what,
              release_cycle_late,
              dev_ar_cycle,
              dev_ar_seen)
      ));
    end
    read_word(AuxBase + 4 * AuxEvent, v);
    $display("%s: run-controller EVENT 0x%03h after the restart; %0d records, %0d iterations",
             what, v, new_recs, iters);
    void'(idscp_report::check(
        new_recs != 0 && first_new_pc == RuNewEntry,
        name,
        $sformatf(
            "%s: the new program's first record at pc 0x%08h (%0d records), expected 0x%08h",
            what,
            first_new_pc,
            new_recs,
            RuNewEntry)
    ));
    void'(idscp_report::check(
        first_acc_seen && first_acc_addr == RuThreshAddr,
        name,
        $sformatf(
            "%s: the new program's first access at 0x%08h (%0d), expected T_THRESHOLD[1] 0x%08h",
            what,
            first_acc_addr,
            first_acc_seen,
            RuThreshAddr)
    ));
    if (first_acc_seen) begin
      print_figure($sformatf("%s: restart pulse to the new program's first access", what),
                   first_acc_cycle - restart_cycle, "cycles");
      print_figure($sformatf("%s: longest wait between records of the new program", what), max_gap,
                   "cycles");
    end
  endtask

  virtual task body();
    foreach (phases[i]) run_phase(phases[i]);
  endtask

endclass
