// idscp_top_rtm_rollback_test: the rollback triggers of a pair other than a mismatch, and the
// escalation of a pair (recovery unit chapter, Rollback of a pair; Rollback, escalation; Start,
// stop, restart, debug and the watchdog; EMU events; run controller chapter, ROLLBACK). Pair
// (1,2) in redundant-thread mode runs rtm_work_short (thread 1, three passes) while harts 3 and 4
// run the same program alone. From the pair's pass 0 on, one trigger at a time, each once both
// rollback records of the one before have been seen and Spacing cycles later (commit points in
// between, so none is a second rollback to one checkpoint):
//  1. a ROLLBACK command of the run controller to the leading hart (RC_ROLLBACK bit 1);
//  2. a ROLLBACK command to the trailing hart (bit 2);
//  3. a register-file parity error of the leading hart: the EMU's register-file injection of
//     hart 1, one codeword bit (ParityBitLead) of its next register write flipped;
//  4. the same of the trailing hart (ParityBitTrail, the parity bit itself);
//  5. the watchdog's stage-1 time-out of the leading hart, with RCV_WDT_ENABLE bit 1 set (the
//     watchdog monitors hart 1 alone, which never sets its heartbeat flag; STATUS cleared and the
//     watchdog disabled after the time-out);
//  6. the same of the trailing hart (RCV_WDT_ENABLE bit 2, hart 2 monitored).
// Expected for each (every trigger of either hart is a trigger of the pair, taken by the
// trailing hart's unit): exactly one rollback record of each hart of the pair with the trigger
// code (4, 4, 1, 1, 3, 3), both at the common checkpoint (the same PC and the same records kept:
// the scoreboard's pair check), one corrected recovery event of the trailing hart (hart 2, addr
// the checkpoint PC, syndrome[2:0] the code, [7:3] for a parity error of the trailing hart the
// source register, a register that the hart wrote after the arm, else 0) and none of the leading
// hart; the ROLLBACK pulse on the commanded hart's rc_ctrl only. RCV_STATUS[2] then counts six
// rollbacks. Then:
//  7. escalation: read port A of hart 2's register file held at a parity error (a permanent
//     fault, by force; the EMU's injection flips one write and cannot make a permanent fault):
//     the pair rolls back (trigger 1), the re-execution's next register read of hart 2 is a
//     second trigger for the same checkpoint, and the pair escalates: one uncorrected recovery
//     event of hart 2 (addr the checkpoint PC of the last rollback, syndrome[2:0] = 1, [8] = 0),
//     no record of the escalation and no record of either hart after it, rc_status of both harts
//     not running from the cycle after the event (one cycle allowed, the chapter does not order
//     the event and the stop), RCV_STATUS[2] state 3, RC STATUS[1] and [2] not running, the
//     control core's EMU interrupt pending at or after the event, the firmware's record (one
//     uncorrected record, B_STATUS source ERR_SRC_RCV, severity uncorrected, hart 2, B_ADDR the
//     checkpoint PC); no record of the trailing hart between its last rollback record and the
//     event consumes an LVQ entry, and they are fewer than K (no commit point of the pair lies
//     there). The force is released at the event and the test
//     restarts both harts (one RESTART write with both bits): both restarts complete without a
//     quiesce time-out (RC EVENT done bits 1 and 2, time-out bits 9 and 10 clear), and the pair
//     runs the program again from the start, in step, to its end.
// Checks besides (base test): the records of both harts against each other and the thread's
// Spike log through the rollbacks (the first run up to the escalation's checkpoint, the rerun),
// the leading hart against the reference model and Spike up to the restart; the results of
// every thread (the pair's from the rerun); every store of the pair to its external data
// written over AXI exactly once per kept store of the leading hart (the first run's up to the
// common checkpoint of the escalation, then the rerun's; the stores that the rollbacks and the
// escalation discarded never), those of harts 3 and 4 once; no mismatch event, no parity stop;
// RTM_STATUS[0] at rest with no mismatch after the rerun.
// Faults it catches: a trigger of one hart that rolls back only that hart, or the two harts to
// different checkpoints (pair check, per-trigger record counts); a trigger dropped, or its code
// wrong (records, events); a rollback event of the leading hart, or none of the trailing hart; a
// discarded held store written, or a store written twice by a re-execution (AXI count); a wrong
// register state after a rollback (records against Spike); a second rollback to one checkpoint
// that does not escalate (rollback count, no uncorrected event), an escalation that stops only
// one hart or lets records through (records and running cycles after the event), an
// escalation record with wrong fields, a pair that cannot be restarted after an escalation (the
// quiesce time-out, the rerun's records and results).
class idscp_top_rtm_rollback_test extends idscp_top_rtm_test;

  localparam word_t RcRestart = idscp_regmap_pkg::RunctlBase + idscp_regmap_pkg::RC_RESTART;
  localparam word_t RcRestartPc = idscp_regmap_pkg::RunctlBase + idscp_regmap_pkg::RC_RESTART_PC;
  localparam word_t RcEvent = idscp_regmap_pkg::RunctlBase + idscp_regmap_pkg::RC_EVENT;
  localparam word_t WdtCtrl = WdtBase + idscp_regmap_pkg::WDT_CTRL;
  localparam word_t WdtKick = WdtBase + idscp_regmap_pkg::WDT_KICK;
  localparam word_t WdtStage1 = WdtBase + idscp_regmap_pkg::WDT_STAGE1;
  localparam word_t WdtStage2 = WdtBase + idscp_regmap_pkg::WDT_STAGE2;
  localparam word_t WdtMonitor = WdtBase + idscp_regmap_pkg::WDT_MONITOR;
  localparam word_t WdtStatus = WdtBase + idscp_regmap_pkg::WDT_STATUS;
  localparam word_t Stage1Limit = 32'd400;
  localparam word_t Stage2Limit = 32'hF_FFFF;
  localparam int unsigned CorePerAon = 4;
  localparam int unsigned ExpiryWait = 4 * CorePerAon * Stage1Limit;
  localparam int unsigned ParityBitLead = 17;
  localparam int unsigned ParityBitTrail = 32;
  localparam int unsigned EventWait = 40000;
  // Cycles between the end of one trigger's rollback and the next trigger.
  localparam int unsigned Spacing = 1500;
  // Cycles after the escalation before the stopped harts' registers are read.
  localparam int unsigned StopWait = 400;
  localparam int unsigned RestartWait = 4000;
  localparam int unsigned NumPhases = 6;

  typedef enum int {
    TrCommand,
    TrParity,
    TrWdt
  } trig_e;

  typedef struct {
    string what;
    trig_e kind;
    int unsigned hart;  // the hart of the trigger: 1 leading, 2 trailing
    word_t cause;  // the trigger code expected in both records
    int unsigned rb[3];  // rb_log sizes of harts 1 and 2 at the trigger
    int unsigned rec0;  // rtm_rb_recs size at the trigger
    int unsigned pulses[3];  // ROLLBACK pulses of harts 1 and 2 before the trigger
    bit seen;  // both rollback records seen
    bit wdt_seen;  // the watchdog's time-out seen (TrWdt)
  } phase_t;

  phase_t phases[$];
  // Escalation phase.
  int unsigned esc_rb[3];  // rb_log sizes at the force
  int unsigned esc_rb_end[3];  // at the restart
  int unsigned esc_pulses[3];  // ROLLBACK pulses of harts 1 and 2 at the force
  bit esc_seen = 1'b0;
  rcv_emu_ev_t esc_ev;
  int unsigned ue_before = 0;
  word_t st_rcv2_before = '0;  // RCV_STATUS[2] before the escalation
  word_t st_rcv[3];  // RCV_STATUS of harts 1, 2 while stopped
  word_t st_rc[3];  // run controller STATUS of harts 1, 2 while stopped
  word_t rc_event = '0;  // run controller EVENT after the restart of both
  bit restarted = 1'b0;
  bit ended_early = 1'b0;
  // The first run's kept stores of the leading hart, up to the escalation's checkpoint.
  idscp_top_retire_item run1_kept[$];
  int unsigned checks_passed = 0;

  function new(string name, idscp_top_env env);
    super.new(name, env);
  endfunction

  virtual function void configure();
    super.configure();
    cmp_prog = "rtm_work_short";
    passes = 3;
    max_cycles = 900000;
    expected_kinds.delete();
  endfunction

  // A check with its pass or fail line.
  function bit chk(bit cond, string id, string msg);
    if (cond) begin
      checks_passed++;
      $display("PASS check %s: %s", id, msg);
    end else begin
      idscp_report::error(name, $sformatf("check %s: %s", id, msg));
    end
    return cond;
  endfunction

  // ------------------------------------------------------------------ stimulus
  // Waits (at most limit cycles) until harts 1 and 2 have more rollback records than rb1, rb2.
  task wait_both_rollbacks(int unsigned rb1, int unsigned rb2, int unsigned limit, output bit seen);
    int unsigned w = 0;
    while ((env.sb.rb_log[1].size() <= rb1 || env.sb.rb_log[2].size() <= rb2) && w < limit) begin
      env.wait_cycles(16);
      w += 16;
    end
    seen = env.sb.rb_log[1].size() > rb1 && env.sb.rb_log[2].size() > rb2;
  endtask

  // Waits for WDT STATUS bit h (the stage-1 time-out of hart h), then clears it.
  task wait_expiry(int unsigned h, output bit seen);
    word_t st;
    seen = 1'b0;
    for (int unsigned w = 0; w < ExpiryWait && !seen; w += 200) begin
      env.wait_cycles(200);
      priv_read(WdtStatus, st);
      seen = st[h];
    end
    if (seen) priv_write(WdtStatus, 32'h1 << h);
  endtask

  task run_phase(string what, trig_e kind, int unsigned h, word_t cause);
    phase_t p;
    p.what = what;
    p.kind = kind;
    p.hart = h;
    p.cause = cause;
    p.rb[0] = 0;
    p.pulses[0] = 0;
    for (int unsigned k = 1; k <= 2; k++) begin
      p.rb[k] = env.sb.rb_log[k].size();
      p.pulses[k] = rcv_latency[k].size();
    end
    p.rec0 = rtm_rb_recs.size();
    p.seen = 1'b0;
    p.wdt_seen = 1'b0;
    case (kind)
      TrCommand: rollback_cmd(32'h1 << h);
      TrParity:  inject_rf(h, (h == 1) ? ParityBitLead : ParityBitTrail);
      default: begin
        priv_write(RcvWdtEnable, 32'h1 << h);
        priv_write(WdtStage1, Stage1Limit);
        priv_write(WdtStage2, Stage2Limit);
        priv_write(WdtMonitor, 32'h1 << h);
        priv_write(WdtCtrl, 32'h1);
        priv_write(WdtKick, 0);
        wait_expiry(h, p.wdt_seen);
        priv_write(WdtCtrl, 32'h0);
        priv_write(RcvWdtEnable, 32'h0);
        priv_write(WdtMonitor, 32'h0);
      end
    endcase
    wait_both_rollbacks(p.rb[1], p.rb[2], EventWait, p.seen);
    $display("phase %s: rollback records %0s (cycle %0d)", what, p.seen ? "seen" : "NOT seen",
             env.cycle());
    phases.push_back(p);
    env.wait_cycles(Spacing);
  endtask

  task restart_pair();
    priv_write(RcRestartPc + 4 * 1, CmpEntryExt);
    priv_write(RcRestartPc + 4 * 2, CmpEntryExt);
    priv_write(RcRestart, 32'h6);
  endtask

  task escalate();
    int unsigned w = 0;
    int unsigned n1 = rcv_restart_cycles[1].size();
    int unsigned n2 = rcv_restart_cycles[2].size();
    read_rcv_status(2, st_rcv2_before);
    for (int unsigned k = 1; k <= 2; k++) begin
      esc_rb[k] = env.sb.rb_log[k].size();
      esc_pulses[k] = rcv_latency[k].size();
    end
    ue_before = rcv_count_events(idscp_pkg::ERR_SRC_RCV, idscp_pkg::SEV_UNCORRECTED, 0);
    rtm_rb_stuck = 1'b1;
    while (rcv_count_events(
        idscp_pkg::ERR_SRC_RCV, idscp_pkg::SEV_UNCORRECTED, 0
    ) == ue_before && w < EventWait) begin
      env.wait_cycles(1);
      w++;
    end
    rtm_rb_stuck = 1'b0;
    esc_seen = w < EventWait;
    foreach (rcv_emu_events[i]) begin
      if (rcv_emu_events[i].src == idscp_pkg::ERR_SRC_RCV &&
          rcv_emu_events[i].sev == idscp_pkg::SEV_UNCORRECTED) begin
        esc_ev = rcv_emu_events[i];
        break;
      end
    end
    env.wait_cycles(StopWait);
    for (int unsigned k = 1; k <= 2; k++) begin
      read_rcv_status(k, st_rcv[k]);
      priv_read(RcStatus + 4 * k, st_rc[k]);
      esc_rb_end[k] = env.sb.rb_log[k].size();
    end
    keep_first_run();
    restart_pair();
    w = 0;
    while ((rcv_restart_cycles[1].size() == n1 || rcv_restart_cycles[2].size() == n2) &&
           w < RestartWait) begin
      env.wait_cycles(4);
      w += 4;
    end
    restarted = rcv_restart_cycles[1].size() > n1 && rcv_restart_cycles[2].size() > n2;
    env.wait_cycles(16);
    priv_read(RcEvent, rc_event);
    priv_write(RcEvent, 32'h0606);
    set_run(32'h1E);
  endtask

  // Before the restart (a pair reset, after which the scoreboard keeps the rerun's records
  // only): the first run's records of the pair up to the common checkpoint of the escalation
  // (the kept records of each hart after its last rollback record; the escalation discarded the
  // records after it, without a record) are compared between the harts and with Spike now, and
  // the leading hart's are kept for the store count.
  function void keep_first_run();
    int unsigned n[3];
    for (int unsigned k = 1; k <= 2; k++) begin
      n[k] = (rtm_sb.pair_rb[k].size() != 0) ? rtm_sb.pair_rb[k][$].kept : rtm_sb.kept[k].size();
      $display("first run: hart %0d keeps %0d records to the escalation's checkpoint, %0d after it",
               k, n[k], rtm_sb.kept[k].size() - n[k]);
      while (rtm_sb.kept[k].size() > n[k]) begin
        void'(rtm_sb.kept[k].pop_back());
        if (rtm_sb.kept_lvq[k].size() != 0) void'(rtm_sb.kept_lvq[k].pop_back());
      end
    end
    run1_kept = rtm_sb.kept[1];
    rtm_sb.check_pair(2);
  endfunction

  virtual task stimulus();
    set_rtm_ctrl(rtm_pairs);
    rtm_rb_probe_clear();
    rtm_rb_on = 1'b1;
    start();
    wait_mark(1, 0);
    run_phase("ROLLBACK command to the leading hart", TrCommand, 1, TrigCommand);
    run_phase("ROLLBACK command to the trailing hart", TrCommand, 2, TrigCommand);
    run_phase("parity error of the leading hart", TrParity, 1, TrigParity);
    run_phase("parity error of the trailing hart", TrParity, 2, TrigParity);
    run_phase("watchdog time-out of the leading hart", TrWdt, 1, TrigWdt);
    run_phase("watchdog time-out of the trailing hart", TrWdt, 2, TrigWdt);
    ended_early = env.sb.tohost_seen[1] || env.sb.exit_seen[1];
    escalate();
    wait_harts_done();
    env.wait_cycles(drain_cycles);
    check_status_end();
    finish();
    rtm_rb_on = 1'b0;
  endtask

  // ------------------------------------------------------------------ checks
  // The k-th corrected recovery event of hart h (idx -1: none).
  function int ce_event(int unsigned h, int unsigned k);
    int unsigned n = 0;
    foreach (rcv_emu_events[i]) begin
      if (rcv_emu_events[i].src != idscp_pkg::ERR_SRC_RCV ||
          rcv_emu_events[i].sev != idscp_pkg::SEV_CORRECTED || rcv_emu_events[i].hart != h)
        continue;
      if (n == k) return i;
      n++;
    end
    return -1;
  endfunction

  // Registers that hart h wrote in its records rtm_rb_recs[from ..] before its next rollback
  // record.
  function void written_regs(int unsigned h, int unsigned from, output bit regs[32]);
    foreach (regs[r]) regs[r] = 1'b0;
    for (int unsigned i = from; i < rtm_rb_recs.size(); i++) begin
      if (rtm_rb_recs[i].hart != h) continue;
      if (rtm_rb_recs[i].rollback) break;
      if (rtm_rb_recs[i].rd_we && rtm_rb_recs[i].rd != 0) regs[rtm_rb_recs[i].rd] = 1'b1;
    end
  endfunction

  function void check_phase(int unsigned k);
    phase_t p = phases[k];
    int unsigned end_rb[3];
    int unsigned n[3];
    string id = $sformatf("phase%0d", k + 1);
    for (int unsigned h = 1; h <= 2; h++) begin
      end_rb[h] = (k + 1 < phases.size()) ? phases[k+1].rb[h] : esc_rb[h];
      n[h] = end_rb[h] - p.rb[h];
    end
    void'(chk(
        p.seen && n[1] == 1 && n[2] == 1,
        {
          id, "_records"
        },
        $sformatf(
            "%s: %0d rollback records of hart 1 and %0d of hart 2, expected one each",
            p.what,
            n[1],
            n[2])
    ));
    if (n[1] == 0 || n[2] == 0) return;
    begin
      idscp_top_retire_sb::rcv_rollback_t r1 = env.sb.rb_log[1][p.rb[1]];
      idscp_top_retire_sb::rcv_rollback_t r2 = env.sb.rb_log[2][p.rb[2]];
      int e = ce_event(2, p.rb[2]);
      void'(chk(
          r1.cause == p.cause && r2.cause == p.cause && r1.pc == r2.pc,
          {
            id, "_code"
          },
          $sformatf(
              "%s: records at 0x%08h (hart 1) and 0x%08h (hart 2), codes %0d and %0d, %s",
              p.what,
              r1.pc,
              r2.pc,
              r1.cause,
              r2.cause,
              $sformatf(
                  "expected the same PC and code %0d", p.cause
              ))
      ));
      if (e < 0) begin
        void'(chk(
            1'b0,
            {
              id, "_event"
            },
            $sformatf(
                "%s: no corrected recovery event of hart 2 for its rollback record", p.what)
        ));
      end else begin
        rcv_emu_ev_t ev = rcv_emu_events[e];
        bit regs[32];
        bit reg_ok;
        string exp_reg;
        int unsigned src = ev.syndrome[7:3];
        // [7:3]: the source register of a parity error (the injected register, one that the
        // faulty hart wrote after the arm), else 0.
        if (p.kind == TrParity) begin
          written_regs(p.hart, p.rec0, regs);
          reg_ok  = src != 0 && regs[src];
          exp_reg = $sformatf(" and a register that hart %0d wrote after the arm", p.hart);
        end else begin
          reg_ok  = src == 0;
          exp_reg = " and register field 0";
        end
        void'(chk(
            ev.addr == r2.pc && word_t'(ev.syndrome[2:0]) == p.cause && reg_ok,
            {
              id, "_event"
            },
            $sformatf(
                "%s: hart 2 event addr 0x%08h syndrome 0x%04h (code %0d, register x%0d), %s%s",
                p.what,
                ev.addr,
                ev.syndrome,
                ev.syndrome[2:0],
                src,
                $sformatf(
                    "expected addr 0x%08h code %0d", r2.pc, p.cause
                ),
                exp_reg)
        ));
      end
      // Figures: cycles from the trigger (the ROLLBACK pulse) to each hart's rollback record.
      if (p.kind == TrCommand && rcv_latency[p.hart].size() > p.pulses[p.hart])
        $display(
            "%s: rollback records %0d (leading) and %0d (trailing) cycles after the pulse",
            p.what,
            longint'(r1.cycle) - longint'(rcv_latency[p.hart][p.pulses[p.hart]].cmd),
            longint'(r2.cycle) - longint'(rcv_latency[p.hart][p.pulses[p.hart]].cmd)
        );
    end
    // ROLLBACK pulses of each hart of the pair from this trigger to the next one: one of the
    // commanded hart for a command, none otherwise.
    begin
      int unsigned np[3];
      bit ok = 1'b1;
      for (int unsigned h = 1; h <= 2; h++) begin
        int unsigned e = (k + 1 < phases.size()) ? phases[k+1].pulses[h] : esc_pulses[h];
        np[h] = e - p.pulses[h];
        if (np[h] != ((p.kind == TrCommand && p.hart == h) ? 1 : 0)) ok = 1'b0;
      end
      void'(chk(
          ok,
          {
            id, "_pulse"
          },
          $sformatf(
              "%s: %0d ROLLBACK pulses of hart 1 and %0d of hart 2, expected %0d and %0d",
              p.what,
              np[1],
              np[2],
              (p.kind == TrCommand && p.hart == 1) ? 1 : 0,
              (p.kind == TrCommand && p.hart == 2) ? 1 : 0)
      ));
    end
    if (p.kind == TrWdt)
      void'(chk(
          p.wdt_seen, {id, "_timeout"}, $sformatf("%s: WDT STATUS bit %0d set", p.what, p.hart)
      ));
  endfunction

  task check_escalation();
    int unsigned n1 = esc_rb_end[1] - esc_rb[1];
    int unsigned n2 = esc_rb_end[2] - esc_rb[2];
    int unsigned bad_code = 0;
    int unsigned after_rb = 0;
    int unsigned after_entry = 0;
    int last_rb = -1;
    word_t ckpt = '1;
    bit irq = 1'b0;
    word_t ue;
    word_t st;
    word_t a;
    void'(chk(
        esc_seen, "esc_event_seen", "an uncorrected recovery event after the permanent fault"
    ));
    for (int unsigned i = esc_rb[2]; i < esc_rb_end[2]; i++)
      if (env.sb.rb_log[2][i].cause != TrigParity) bad_code++;
    for (int unsigned i = esc_rb[1]; i < esc_rb_end[1]; i++)
      if (env.sb.rb_log[1][i].cause != TrigParity) bad_code++;
    void'(chk(
        n1 >= 1 && n1 == n2 && bad_code == 0,
        "esc_rollbacks",
        $sformatf(
            "before the escalation %0d rollback records of hart 1 and %0d of hart 2, %s",
            n1,
            n2,
            $sformatf(
                "%0d not of trigger 1; expected at least one each, of trigger 1", bad_code
            ))
    ));
    if (n2 != 0) ckpt = env.sb.rb_log[2][esc_rb_end[2]-1].pc;
    // Records of the trailing hart between its last rollback record and the event: none may be
    // a commit point of the pair at an entry (a record that consumes an LVQ entry: an access, a
    // fault, an interrupt, a non-deterministic CSR read, a CSR mark; an interval mark needs K
    // records), else the trigger would be for a newer checkpoint and roll back.
    foreach (rtm_rb_recs[i]) begin
      if (rtm_rb_recs[i].hart != 2 || rtm_rb_recs[i].cycle > rtm_rb_esc_cycle) continue;
      if (rtm_rb_recs[i].rollback) begin
        last_rb = i;
        after_rb = 0;
        after_entry = 0;
      end else if (last_rb >= 0) begin
        after_rb++;
        if (idscp_top_rtm_sb::lvq_kind(
                rtm_rb_recs[i].r
            ) || idscp_top_rtm_sb::csr_mark(
                rtm_rb_recs[i].r
            ))
          after_entry++;
      end
    end
    void'(chk(
        rtm_rb_esc_cycle != 0 && last_rb >= 0 && after_entry == 0 &&
                  after_rb < rtm_sb.mark_interval,
        "esc_same_checkpoint",
        $sformatf(
            "hart 2 retired %0d records between its last rollback record and the escalation, %s",
            after_rb,
            $sformatf(
                "%0d of them at an LVQ entry (expected none, and fewer than K = %0d records)",
                after_entry,
                rtm_sb.mark_interval
            ))
    ));
    void'(chk(
        esc_ev.hart == 2 && esc_ev.addr == ckpt && esc_ev.syndrome[2:0] == 3'd1 &&
                  esc_ev.syndrome[8] == 1'b0 && rcv_count_events(
            idscp_pkg::ERR_SRC_RCV, idscp_pkg::SEV_UNCORRECTED, 0
        ) == 1,
        "esc_fields",
        $sformatf(
            "escalation event hart %0d addr 0x%08h syndrome 0x%04h (%0d in all), %s",
            esc_ev.hart,
            esc_ev.addr,
            esc_ev.syndrome,
            rcv_count_events(
                idscp_pkg::ERR_SRC_RCV, idscp_pkg::SEV_UNCORRECTED, 0
            ),
            $sformatf(
                "expected one, hart 2, addr 0x%08h, code 1, bit 8 clear", ckpt
            ))
    ));
    for (int unsigned h = 1; h <= 2; h++) begin
      void'(chk(
          rtm_rb_esc_recs[h] == 0 && rtm_rb_esc_running[h] <= 1,
          $sformatf(
              "esc_stop_hart%0d", h
          ),
          $sformatf(
              "hart %0d from the escalation to its restart: %0d records, %0d cycles running",
              h,
              rtm_rb_esc_recs[h],
              rtm_rb_esc_running[h])
      ));
      void'(chk(
          st_rc[h][0] == 1'b0,
          $sformatf(
              "esc_rc_status%0d", h
          ),
          $sformatf(
              "run controller STATUS[%0d] 0x%02h while stopped: running bit clear", h, st_rc[h])
      ));
    end
    void'(chk(
        st_rcv[2][1:0] == 2'd3,
        "esc_rcv_status",
        $sformatf(
            "RCV_STATUS[2] 0x%08h while stopped: state %0d, expected 3 (RCV_STATUS[1] 0x%08h)",
            st_rcv[2],
            st_rcv[2][1:0],
            st_rcv[1])
    ));
    // The EMU's record interrupt is a level: pending at the event's cycle or raised after it.
    begin
      longint unsigned last_rise = 0;
      longint unsigned last_fall = 0;
      bit rose = 1'b0;
      foreach (rcv_cc_irq_rises[i]) begin
        if (rcv_cc_irq_rises[i] >= esc_ev.cycle) irq = 1'b1;
        if (rcv_cc_irq_rises[i] <= esc_ev.cycle) begin
          last_rise = rcv_cc_irq_rises[i];
          rose = 1'b1;
        end
      end
      foreach (rcv_cc_irq_falls[i])
      if (rcv_cc_irq_falls[i] <= esc_ev.cycle) last_fall = rcv_cc_irq_falls[i];
      if (rose && last_fall < last_rise) irq = 1'b1;
    end
    void'(chk(
        esc_seen && irq,
        "esc_cc_irq",
        "the control core's EMU interrupt pending at or after the escalation"
    ));
    read_word(RcvUeRecords, ue);
    read_word(RcvLastStatus, st);
    read_word(RcvLastAddr, a);
    void'(chk(
        ue == 1 && ((st >> StSrcLsb) & 32'h1F) == word_t'(idscp_pkg::ERR_SRC_RCV) &&
                  ((st >> StSevLsb) & 32'h3) == word_t'(idscp_pkg::SEV_UNCORRECTED) &&
                  ((st >> StHartLsb) & 32'h7) == 2 && a == ckpt,
        "esc_record",
        $sformatf(
            "firmware: %0d uncorrected records, the last recovery record B_STATUS 0x%08h %s",
            ue,
            st,
            $sformatf(
                "B_ADDR 0x%08h; expected 1, source %0d, uncorrected, hart 2, 0x%08h",
                a,
                idscp_pkg::ERR_SRC_RCV,
                ckpt
            ))
    ));
    void'(chk(
        restarted && rc_event[2:1] == 2'b11 && rc_event[10:9] == 2'b00,
        "esc_restart",
        $sformatf(
            "restart of both harts after the escalation: pulses %0d, RC EVENT 0x%04h %s",
            restarted,
            rc_event,
            "(expected done bits 1 and 2, no quiesce time-out)")
    ));
  endtask

  // Recovery and mismatch events of the run: no mismatch event; every corrected recovery event
  // is of the trailing hart and matches its rollback records in order (addr, code); no event of
  // a leading hart or of a hart alone; one escalation (hart 2); no register-file parity stop.
  function void check_pair_events();
    int unsigned k = 0;
    int unsigned other = 0;
    int unsigned bad = 0;
    foreach (rcv_emu_events[i]) begin
      rcv_emu_ev_t e = rcv_emu_events[i];
      if (e.src != idscp_pkg::ERR_SRC_RCV || e.sev != idscp_pkg::SEV_CORRECTED) continue;
      if (e.hart != 2 || k >= env.sb.rb_log[2].size()) begin
        other++;
        continue;
      end
      if (e.addr != env.sb.rb_log[2][k].pc || word_t'(e.syndrome[2:0]) != env.sb.rb_log[2][k].cause)
        bad++;
      k++;
    end
    void'(chk(
        rtm_emu_events.size() == 0,
        "mismatch_events",
        $sformatf(
            "%0d mismatch events (source ERR_SRC_RTM), expected 0", rtm_emu_events.size())
    ));
    void'(chk(
        other == 0 && bad == 0 && k == env.sb.rb_log[2].size(),
        "rollback_events",
        $sformatf(
            "%0d corrected recovery events of hart 2 for %0d rollback records (%0d %s",
            k,
            env.sb.rb_log[2].size(),
            bad,
            $sformatf(
                "wrong), %0d of other harts", other
            ))
    ));
    for (int unsigned h = 3; h <= 4; h++)
    void'(chk(
        env.sb.rb_log[h].size() == 0,
        $sformatf(
            "alone_hart%0d", h
        ),
        $sformatf(
            "hart %0d (alone): %0d rollback records", h, env.sb.rb_log[h].size())
    ));
    void'(chk(
        rcv_count_events(
            idscp_pkg::ERR_SRC_CMP_RF, idscp_pkg::SEV_UNCORRECTED, 0
        ) == 0,
        "no_parity_stop",
        "no register-file parity stop event"
    ));
  endfunction

  // Every store of the pair to its external data written over AXI once per kept store of the
  // leading hart: the first run's up to the escalation's checkpoint, then the rerun's (the writes
  // to a doubleword in order); threads 3 and 4 as in the base test.
  virtual function void check_stores();
    wr_t exp[word_t][$];
    wr_t act[word_t][$];
    int unsigned n_exp = 0;
    int unsigned n_act = 0;
    int unsigned bad = 0;
    word_t lo;
    word_t hi;
    idscp_top_retire_item recs[$];
    store_range(1, lo, hi);
    recs = run1_kept;
    foreach (rtm_sb.kept[1][i]) recs.push_back(rtm_sb.kept[1][i]);
    foreach (recs[i]) begin
      idscp_pkg::retire_t r = recs[i].r;
      wr_t w;
      if (r.trap || !r.mem_valid || !r.mem_write || r.mem_addr < lo || r.mem_addr >= hi) continue;
      w.strb = '0;
      w.data = '0;
      for (int k = 0; k < 4; k++) begin
        if (!r.mem_be[k]) continue;
        w.strb[r.mem_addr[2:0]+k] = 1'b1;
        w.data[8*(r.mem_addr[2:0]+k)+:8] = r.mem_wdata[8*k+:8];
      end
      exp[{r.mem_addr[31:3], 3'b000}].push_back(w);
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
        logic [63:0] m = '0;
        bit ok = act.exists(dw) && k < act[dw].size();
        for (int b = 0; b < 8; b++) if (exp[dw][k].strb[b]) m[8*b+:8] = 8'hFF;
        if (ok)
          ok = act[dw][k].strb == exp[dw][k].strb && (act[dw][k].data & m) == (exp[dw][k].data & m);
        if (!ok && bad++ < 3)
          idscp_report::error(name, $sformatf(
                              "check pair_stores: doubleword 0x%08h store %0d: %s",
                              dw,
                              k,
                              ok ? "" : "no AXI write with its byte enables and data"
                              ));
      end
    end
    void'(chk(
        bad == 0 && n_exp == n_act && n_exp != 0 && run1_kept.size() != 0,
        "pair_stores",
        $sformatf(
            "thread 1: %0d kept stores (first run to the escalation's checkpoint and rerun), %s",
            n_exp,
            $sformatf(
                "%0d AXI writes to its external data (%0d wrong)", n_act, bad
            ))
    ));
    check_stores_once(3);
    check_stores_once(4);
  endfunction

  virtual task check_end();
    word_t v;
    void'(chk(
        phases.size() == NumPhases && !ended_early,
        "phases_run",
        $sformatf(
            "%0d of %0d trigger phases run before the pair's end (ended early: %0d)",
            phases.size(),
            NumPhases,
            ended_early)
    ));
    foreach (phases[k]) check_phase(k);
    void'(chk(
        st_rcv2_before[15:8] == NumPhases,
        "rcv_status_count",
        $sformatf(
            "RCV_STATUS[2] 0x%08h after the six triggers: %0d rollbacks, expected %0d",
            st_rcv2_before,
            st_rcv2_before[15:8],
            NumPhases)
    ));
    check_escalation();
    check_pair_events();
    for (int unsigned h = 1; h <= 2; h++)
      void'(chk(
          env.sb.rb_log[h].size() == esc_rb_end[h],
          $sformatf(
              "rerun_hart%0d", h
          ),
          $sformatf(
              "hart %0d: %0d rollback records in the rerun, expected 0",
              h,
              env.sb.rb_log[h].size() - esc_rb_end[h])
      ));
    $display("%0d checks of this test passed", checks_passed);
  endtask

  // As the base test's body, with this test's event check in place of the base test's (which
  // expects no escalation).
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
    check_end();
    void'(idscp_report::check(
        cmd_timeouts == 0, name, $sformatf("%0d firmware commands timed out", cmd_timeouts)
    ));
  endtask

endclass
