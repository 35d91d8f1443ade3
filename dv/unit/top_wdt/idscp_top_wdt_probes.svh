// idscp_top_wdt_probes: probes of the top-level test top_wdt (watchdog; idscp_top_wdt_test).
// Included in the module tb_top_tests, whose harness instance is u_tb. The probes follow the
// control core's phase marker (its store to the mailbox marker word on the TCM port), find the
// clk_aon edges at which the watchdog's always-on half executes a kick in the cycle of a stage-1
// expiry (u_tb.u_dut.u_periph.u_wdt.u_aon) and check the next edge (time-out recorded in STATUS,
// count restarted at 0), watch wdt_reset_req_o against the phases and pass the run controller's
// restart pulses to the scoreboard. They only watch, and only while top_wdt runs (wdt_test is
// set by make_test()).

localparam idscp_cfg_pkg::cfg_t WdtCfg = `IDSCP_TB_CFG;
// wdt_test.h: harts, entry, work, phase markers.
localparam int unsigned WdtHart = 1;
localparam int unsigned WdtIdleHart = 2;
// Hart 1's entry: the ITCM in server-main, external memory in bring-up (4 KB ITCM; programs
// cc_wdt_2 and wdt_cmp_2, built with WDT_BRINGUP_MIN).
localparam bit WdtBringup = WdtCfg.num_cmp_harts == 2;
localparam word_t WdtCmpEntry = WdtBringup ? 32'h8000_0000 : 32'h0000_2000;
localparam int unsigned WdtIterations = 24;
localparam word_t WdtMul = 33;
localparam word_t WdtXor = 32'h5A;
localparam word_t WdtSumInit = 32'h1234;
localparam word_t WdtPhaseStage2 = 32'hA3;
localparam word_t WdtCcMark = MarkBase;

idscp_top_sys_test wdt_test = null;
word_t wdt_cc_phase = '0;
bit wdt_stage2_started = 1'b0;  // the firmware's stage-2 phase marker was seen
int unsigned wdt_coincidences = 0;
int unsigned wdt_coincidence_bad = 0;
bit wdt_check_next_aon = 1'b0;
bit wdt_reset_req_seen = 1'b0;
int unsigned wdt_reset_req_early = 0;
int unsigned wdt_reset_req_drop = 0;
int unsigned wdt_fatal_rises = 0;
logic wdt_fatal_q = 1'b0;
longint unsigned wdt_aon_cycle = 0;
int unsigned wdt_traced = 0;
localparam int unsigned WdtMaxTrace = 400;

always @(posedge u_tb.clk_core) begin
  if (wdt_test != null && u_tb.sys_if.rst_core_n) begin
    if (u_tb.u_dut.ccd_req_valid && u_tb.u_dut.ccd_req_ready &&
        u_tb.u_dut.ccd_req.op == idscp_pkg::TCM_OP_WRITE && u_tb.u_dut.ccd_req.addr == WdtCcMark)
      wdt_cc_phase = u_tb.u_dut.ccd_req.wdata[31:0];
    if (wdt_cc_phase == WdtPhaseStage2) wdt_stage2_started = 1'b1;
    if (u_tb.sys_if.err_fatal && !wdt_fatal_q && wdt_stage2_started) wdt_fatal_rises++;
    wdt_fatal_q = u_tb.sys_if.err_fatal;
    if (u_tb.sys_if.wdt_reset_req === 1'b1) begin
      wdt_reset_req_seen = 1'b1;
      if (!wdt_stage2_started) wdt_reset_req_early++;
    end else if (wdt_reset_req_seen) begin
      wdt_reset_req_drop++;
    end
    for (int unsigned i = 0; i < WdtCfg.num_cmp_harts; i++) begin
      if (u_tb.u_dut.rc_ctrl[i].restart)
        wdt_test.sys_sb.note_restart(i + 1, u_tb.u_dut.rc_ctrl[i].restart_pc);
    end
  end
end

// Always-on half: a kick executed at the edge of a stage-1 expiry; the next edge shows the
// outcome (the expiry's time-out of the monitored hart in STATUS, the count at 0).
always @(posedge u_tb.clk_aon) begin
  if (wdt_test != null && u_tb.sys_if.rst_aon_n) begin
    wdt_aon_cycle++;
    // Trace of the register writes executed and of the expiries (for reading failures).
    if (wdt_traced < WdtMaxTrace && (u_tb.u_dut.u_periph.u_wdt.u_aon.exec_wr ||
                              u_tb.u_dut.u_periph.u_wdt.u_aon.s1_expire ||
                              u_tb.u_dut.u_periph.u_wdt.u_aon.s2_expire)) begin
      wdt_traced++;
      idscp_report::info("probe", $sformatf(
                         "aon %0d phase 0x%0h: write %0d reg %0d data 0x%0h, count %0d, %s%s",
                         wdt_aon_cycle,
                         wdt_cc_phase,
                         u_tb.u_dut.u_periph.u_wdt.u_aon.exec_wr,
                         u_tb.u_dut.u_periph.u_wdt.u_aon.acc_i.idx,
                         u_tb.u_dut.u_periph.u_wdt.u_aon.acc_i.wdata,
                         u_tb.u_dut.u_periph.u_wdt.u_aon.count_q,
                         u_tb.u_dut.u_periph.u_wdt.u_aon.s1_expire ? "stage 1 " : "",
                         u_tb.u_dut.u_periph.u_wdt.u_aon.s2_expire ? "stage 2" : ""
                         ));
    end
    if (wdt_check_next_aon) begin
      wdt_check_next_aon = 1'b0;
      if (u_tb.u_dut.u_periph.u_wdt.u_aon.count_q != 0 ||
          !u_tb.u_dut.u_periph.u_wdt.u_aon.status_q[WdtIdleHart])
        wdt_coincidence_bad++;
    end
    if (u_tb.u_dut.u_periph.u_wdt.u_aon.kick && u_tb.u_dut.u_periph.u_wdt.u_aon.s1_expire &&
        u_tb.u_dut.u_periph.u_wdt.u_aon.monitor_q[WdtIdleHart]) begin
      wdt_coincidences++;
      wdt_check_next_aon = 1'b1;
      // The expiry's time-out is taken with the flags of this cycle, before the kick clears
      // them.
      if (!u_tb.u_dut.u_periph.u_wdt.u_aon.timeouts[WdtIdleHart]) wdt_coincidence_bad++;
    end
  end
end
