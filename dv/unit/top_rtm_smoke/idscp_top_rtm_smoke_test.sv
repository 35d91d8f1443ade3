// idscp_top_rtm_smoke_test: bring-up of the redundant-thread mode (recovery unit chapter,
// section Redundant-thread mode; server-main). The test sets pair 0 (harts 1 and 2) in redundant
// mode through RTM_CTRL while the harts are stopped after reset; the firmware cc_rtm_p1 starts
// the pair as the chapter's start protocol says (one RESTART write with both bits, then RUN of
// harts 1..4) and runs rcv_crc_p1 (rcv_crc built for the threads 1, 3 and 4): hart 2 takes hart
// 1's thread (it reads hart 1's mhartid), harts 3 and 4 run their own. Checks: RTM_CTRL reads 1
// after the write; a write clearing it while the pair runs is refused (the bit stays 1); every
// record of hart 2 equals hart 1's record of the same number (the retire scoreboard's twin
// check), at least RecordsMin of them, and once hart 1 has ended (its tohost store, then its
// final sleep) hart 2 has retired every one of hart 1's records; no rollback and RTM_STATUS[0]
// at rest at the end (no mismatch, the pair's bit, empty queues, a lag of 0); hart 1 against
// the model and Spike, harts 3 and 4 likewise, every CRC32 exact, and each store of hart 1
// performed once (the AXI scoreboard against the model: base test). A configuration without the
// mode fails the test (check rtm_built).
class idscp_top_rtm_smoke_test extends idscp_top_rcv_test;

  localparam word_t RtmCtrl = RcvRegBase + 32'h00C;
  localparam word_t RtmStatus0 = RcvRegBase + 32'h010;
  localparam int unsigned RecordsMin = 5000;
  localparam int unsigned DoneWait = 400000;
  // Cycles after hart 2 has caught up with hart 1's last record before RTM_STATUS is read.
  localparam int unsigned RestWait = 2000;
  localparam int unsigned LeadHart = 1;
  localparam int unsigned TrailHart = 2;

  word_t ctrl_after_set;
  word_t ctrl_after_refused;
  word_t status_end;

  function new(string name, idscp_top_env env);
    super.new(name, env);
    if (env.cfg.rtm) rcv_sb.set_twin(TrailHart, LeadHart);
  endfunction

  virtual function void configure();
    super.configure();
    cc_prog   = "cc_rtm_p1";
    cmp_prog  = "rcv_crc_p1";
    // Harts 1, 3 and 4 are checked against the model and Spike; hart 2 against hart 1.
    hart_mask = 32'h1A;
  endfunction

  // A configuration without the mode fails the test (check rtm_built) and runs nothing: the
  // program is built for the pair's thread.
  virtual task body();
    if (!env.cfg.rtm) begin
      idscp_report::error(name, "check rtm_built: Cfg.rtm is 0, the mode has no logic");
      return;
    end
    super.body();
  endtask

  // The leading hart has stored tohost and retired its final WFI (crt0_cmp.S: it sleeps).
  function bit lead_ended();
    return env.sb.tohost_seen[LeadHart] &&
        env.sb.last_rec[LeadHart].insn == idscp_riscv_pkg::INSN_WFI;
  endfunction

  virtual task stimulus();
    priv_write(RtmCtrl, 32'h1);
    priv_read(RtmCtrl, ctrl_after_set);
    start();
    wait_mark(1, 4);
    priv_write(RtmCtrl, 32'h0);
    priv_read(RtmCtrl, ctrl_after_refused);
    // Until the leading hart has ended (tohost, then its sleep) and the trailing hart has caught
    // up with its records.
    for (int unsigned i = 0; i < DoneWait; i += 64) begin
      if (lead_ended() && env.sb.twin_q[LeadHart].size() == 0 && env.sb.retired[TrailHart] > 0)
        break;
      env.wait_cycles(64);
    end
    env.wait_cycles(RestWait);
    priv_read(RtmStatus0, status_end);
    finish();
  endtask

  virtual task check_end();
    void'(idscp_report::check(
        ctrl_after_set == 32'h1,
        name,
        $sformatf(
            "RTM_CTRL 0x%08h after setting pair 0, expected 0x1", ctrl_after_set)
    ));
    void'(idscp_report::check(
        ctrl_after_refused == 32'h1,
        name,
        $sformatf(
            "RTM_CTRL 0x%08h after a refused clear, expected 0x1", ctrl_after_refused)
    ));
    void'(idscp_report::check(
        env.sb.twin_errors[TrailHart] == 0,
        name,
        $sformatf(
            "%0d trailing-hart records differ from the leading hart's",
            env.sb.twin_errors[TrailHart])
    ));
    void'(idscp_report::check(
        env.sb.twin_checks[TrailHart] >= RecordsMin,
        name,
        $sformatf(
            "%0d trailing-hart records compared, expected at least %0d",
            env.sb.twin_checks[TrailHart],
            RecordsMin)
    ));
    void'(idscp_report::check(
        env.sb.retired[TrailHart] == env.sb.retired[LeadHart],
        name,
        $sformatf(
            "hart 2 retired %0d records, hart 1 %0d",
            env.sb.retired[TrailHart],
            env.sb.retired[LeadHart])
    ));
    void'(idscp_report::check(
        env.sb.twin_rollbacks[TrailHart] == 0 && env.sb.rollbacks[LeadHart] == 0,
        name,
        $sformatf(
            "%0d rollback records of the pair",
            env.sb.twin_rollbacks[TrailHart] + env.sb.rollbacks[LeadHart])
    ));
    void'(idscp_report::check(
        status_end[7:0] == 0 && status_end[11] && status_end[31:12] == 0,
        name,
        $sformatf(
            "RTM_STATUS[0] 0x%08h at the end: a mismatch, no pair bit, queues not empty or a lag",
            status_end)
    ));
    $display("top_rtm_smoke: %0d records of hart 1, %0d of hart 2 compared; RTM_STATUS[0] 0x%08h",
             env.sb.retired[LeadHart], env.sb.twin_checks[TrailHart], status_end);
  endtask

endclass
