// idscp_top_rtm_ctrl_test: the register rules and the start, stop and restart of a pair
// (recovery unit chapter, Start, stop, restart, debug and the watchdog; Redundant-thread
// registers). Harts 1..4 run rtm_work_short (rtm_work_p1 with three passes); every write below
// is a control-core store whose error response the firmware reads in INTC BUSERR bit 0 after a
// FENCE, and every value is read back.
// * Before any start (all harts stopped): RTM_CTRL = 1, 0, 1 each performed without error; a
//   write of RTM_STATUS[0], of the RTM_STATUS slot of a pair that does not exist (0x018) and of
//   offset 0x01C answers with error.
// * The start (the firmware restarts harts 1 and 2 together, then RUN = 1..4). While they run:
//   RTM_CTRL = 0 (clears bit 0) answers with error and leaves 1; RTM_CTRL = 3 (sets bit 1 while
//   harts 3 and 4 run) answers with error and leaves 1; RTM_CTRL = 1 (no change) has no error.
// * A restart of both harts of the pair together (one RESTART write) at pass 1: the pair runs
//   the program again from the start as a pair, no mismatch.
// * A restart of the trailing hart alone at pass 1 of the rerun: the chapter leaves the pair's
//   results undefined until both harts are restarted together, so nothing of the pair is checked
//   from then (its records are counted, its mismatch events are free) until OutOfStep cycles
//   later both harts are restarted together (one RESTART write): from their restart pulses on
//   the pair runs the program from the start once more, in step (records compared, no mismatch
//   event, no rollback) and ends right.
// * The pair at rest after that run (RTM_STATUS[0]: the bit, the mismatches of the out-of-step
//   time counted, no lag, empty queues), then the stop protocol: RUN of hart 1 cleared,
//   RTM_STATUS[0] with a lag of 0 and an empty SCQ, RUN of hart 2 cleared; then RTM_CTRL = 0 is
//   performed without error. Both harts are restarted and run alone (mode off): hart 1 as thread
//   1 again and hart 2 as thread 2 (its own mhartid), each with its results right.
// Checks besides: the records of both harts against each other and the reference model through
// the restarts (not while out of step), the leading hart against Spike up to the restart of
// pass 1, threads 3 and 4 against Spike, every thread's results (thread 1 and 2 after their runs
// alone), the stores of threads 2, 3 and 4 once over AXI (each of their runs wrote its data once;
// the pair's thread ran several times), the events: no mismatch outside the out-of-step time, a
// recovery event of the trailing hart per rollback record.
// Faults it catches: RTM_CTRL changed while a hart runs (read-back, the pair's records), no error
// response, a pair that starts without the restart, a stop that loses the trailing hart's last
// stores, a pair that a restart of both harts does not bring back in step.
class idscp_top_rtm_ctrl_test extends idscp_top_rtm_test;

  localparam word_t RcRestart = idscp_regmap_pkg::RunctlBase + idscp_regmap_pkg::RC_RESTART;
  localparam word_t RcRestartPc = idscp_regmap_pkg::RunctlBase + idscp_regmap_pkg::RC_RESTART_PC;
  localparam int unsigned PollLimit = 400;
  // Cycles after the end of a run (the trailing hart's exit store) before RTM_STATUS is read.
  localparam int unsigned EndWait = 3000;
  // Cycles between the restart of the trailing hart alone and the restart of both.
  localparam int unsigned OutOfStep = 4000;

  // Register-rule results: name, expected error, error, value read back, expected value.
  typedef struct {
    string what;
    bit exp_err;
    bit err;
    word_t readback;
    word_t exp_value;
  } rule_t;
  rule_t rules[$];
  int unsigned stop_polls = 0;
  bit stop_ok = 1'b0;

  function new(string name, idscp_top_env env);
    super.new(name, env);
  endfunction

  virtual function void configure();
    super.configure();
    cmp_prog = "rtm_work_short";
    passes = 3;
    max_cycles = 1200000;
    pair_spike = 1'b0;
    expected_kinds.delete();
  endfunction

  // One write with its error response; then RTM_CTRL read back.
  task rule(string what, word_t addr, word_t data, bit exp_err, word_t exp_ctrl);
    rule_t r;
    r.what = what;
    r.exp_err = exp_err;
    r.exp_value = exp_ctrl;
    priv_write_check(addr, data, r.err);
    priv_read(RtmCtrl, r.readback);
    rules.push_back(r);
  endtask

  task restart(word_t mask);
    for (int unsigned h = 1; h <= 4; h++) if (mask[h]) priv_write(RcRestartPc + 4 * h, CmpEntryExt);
    priv_write(RcRestart, mask);
  endtask

  virtual task stimulus();
    word_t v;
    int unsigned n0;
    int unsigned n1;
    int unsigned n2;
    rule("RTM_CTRL = 1, harts stopped", RtmCtrl, 1, 1'b0, 1);
    rule("RTM_CTRL = 0, harts stopped", RtmCtrl, 0, 1'b0, 0);
    rule("RTM_CTRL = 1 again, harts stopped", RtmCtrl, 1, 1'b0, 1);
    rule("write of RTM_STATUS[0]", RtmStatusBase, 32'hFFFF_FFFF, 1'b1, 1);
    rule("write of RTM_STATUS[2] (no pair 2)", RtmStatusBase + 8, 0, 1'b1, 1);
    rule("write of offset 0x01C", RcvRegBase + 32'h01C, 0, 1'b1, 1);
    start();
    wait_mark(1, 1);
    rule("RTM_CTRL = 0, pair 0 running", RtmCtrl, 0, 1'b1, 1);
    rule("RTM_CTRL = 3, harts 3 and 4 running", RtmCtrl, 3, 1'b1, 1);
    rule("RTM_CTRL = 1, no change, pair running", RtmCtrl, 1, 1'b0, 1);
    // Both harts restarted together: the pair runs again from the start.
    n0 = rcv_restart_cycles[1].size();
    restart(32'h6);
    // The trailing hart restarted alone: the pair is out of step (its results undefined) until
    // both harts are restarted together.
    wait_mark_after(1, 1, n0);
    rtm_sb.set_out_of_step(1);
    free_lo = env.cycle();
    restart(32'h4);
    env.wait_cycles(OutOfStep);
    n1 = rcv_restart_cycles[1].size();
    n2 = rcv_restart_cycles[2].size();
    rtm_sb.rejoin(1, env.cycle());
    restart(32'h6);
    while ((rcv_restart_cycles[1].size() == n1 || rcv_restart_cycles[2].size() == n2) &&
           env.cycle() < max_cycles)
      env.wait_cycles(4);
    free_hi = env.cycle();
    // The pair's run from the restart of both to its end: the trailing hart's exit store.
    while (rtm_sb.last_exit_cycle[2] <= free_hi && env.cycle() < max_cycles) env.wait_cycles(16);
    env.wait_cycles(EndWait);
    check_status_end();
    // Stop protocol, then the bit cleared and both harts run alone.
    set_run(32'h1C);
    for (stop_polls = 0; stop_polls < PollLimit; stop_polls++) begin
      read_rtm_status(0, v);
      if (st_lag(v) == 0 && st_scq(v) == 0) break;
    end
    stop_ok = stop_polls < PollLimit;
    set_run(32'h18);
    rule("RTM_CTRL = 0 after the stop", RtmCtrl, 0, 1'b0, 0);
    rtm_sb.end_pair(1);
    rtm_pairs = 0;
    n0 = rcv_restart_cycles[1].size();
    restart(32'h6);
    set_run(32'h1E);
    wait_mark_after(1, int'(passes), n0);
    while (!done_word(2) && env.cycle() < max_cycles) env.wait_cycles(64);
    env.wait_cycles(EndWait);
    finish();
  endtask

  // Waits until hart h stores mark m after a restart pulse of it that follows its first n0.
  task wait_mark_after(int unsigned h, int m, int unsigned n0);
    while (env.cycle() < max_cycles) begin
      if (rcv_restart_cycles[h].size() > n0 && env.sb.mark_cycle[h].exists(
              m
          ) && env.sb.mark_cycle[h][m] > rcv_restart_cycles[h][$])
        break;
      env.wait_cycles(16);
    end
  endtask

  function bit done_word(int unsigned t);
    return env.mem.read(MboxDone + 4 * t, 4) == DoneMagic;
  endfunction

  // The pair's thread ran several times: the stores of threads 2 (hart 2 alone), 3 and 4.
  virtual function void check_stores();
    check_stores_once(2);
    check_stores_once(3);
    check_stores_once(4);
  endfunction

  virtual task check_end();
    foreach (rules[i]) begin
      void'(idscp_report::check(
          rules[i].err == rules[i].exp_err && rules[i].readback == rules[i].exp_value,
          name,
          $sformatf(
              "%s: error %0d (expected %0d), RTM_CTRL 0x%0h (expected 0x%0h)",
              rules[i].what,
              rules[i].err,
              rules[i].exp_err,
              rules[i].readback,
              rules[i].exp_value)
      ));
    end
    void'(idscp_report::check(
        stop_ok, name, $sformatf("stop: lag and SCQ not 0 after %0d RTM_STATUS reads", stop_polls)
    ));
  endtask

endclass
