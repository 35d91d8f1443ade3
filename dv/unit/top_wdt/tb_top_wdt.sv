// tb_top_wdt: watchdog at the top level (idscp_top_wdt_test). The probes follow the control
// core's phase marker (its store to the mailbox marker word on the TCM port), find the clk_aon
// edges at which the watchdog's always-on half executes a kick in the cycle of a stage-1 expiry
// (u_dut.u_periph.u_wdt.u_aon) and check the next edge (time-out recorded in STATUS, count
// restarted at 0), watch wdt_reset_req_o against the phases and pass the run controller's
// restart pulses to the scoreboard.
module tb_top_wdt;

  import idscp_dv_pkg::*;
  import idscp_ref_pkg::*;
  import idscp_agents_pkg::*;
  import idscp_top_tb_pkg::*;

  localparam idscp_cfg_pkg::cfg_t Cfg = `IDSCP_TB_CFG;
  // wdt_test.h: harts, entry, work, phase markers.
  localparam int unsigned WdtHart = 1;
  localparam int unsigned WdtIdleHart = 2;
  localparam word_t WdtCmpEntry = 32'h0000_2000;
  localparam int unsigned WdtIterations = 24;
  localparam word_t WdtMul = 33;
  localparam word_t WdtXor = 32'h5A;
  localparam word_t WdtSumInit = 32'h1234;
  localparam word_t PhaseStage2 = 32'hA3;
  localparam word_t CcMark = MarkBase;

  word_t cc_phase = '0;
  bit stage2_started = 1'b0;  // the firmware's stage-2 phase marker was seen
  int unsigned coincidences = 0;
  int unsigned coincidence_bad = 0;
  bit check_next_aon = 1'b0;
  bit reset_req_seen = 1'b0;
  int unsigned reset_req_early = 0;
  int unsigned reset_req_drop = 0;
  int unsigned fatal_rises = 0;
  logic fatal_q = 1'b0;
  longint unsigned aon_cycle = 0;
  int unsigned traced = 0;
  localparam int unsigned MaxTrace = 400;

  `include "idscp_top_sys_sb.sv"
  `include "idscp_top_sys_test.sv"
  `include "idscp_top_wdt_test.sv"

idscp_top_wdt_test test;

  tb_top u_tb ();

  always @(posedge u_tb.clk_core) begin
    if (u_tb.sys_if.rst_core_n) begin
      if (u_tb.u_dut.ccd_req_valid && u_tb.u_dut.ccd_req_ready &&
          u_tb.u_dut.ccd_req.op == idscp_pkg::TCM_OP_WRITE && u_tb.u_dut.ccd_req.addr == CcMark)
        cc_phase = u_tb.u_dut.ccd_req.wdata[31:0];
      if (cc_phase == PhaseStage2) stage2_started = 1'b1;
      if (u_tb.sys_if.err_fatal && !fatal_q && stage2_started) fatal_rises++;
      fatal_q = u_tb.sys_if.err_fatal;
      if (u_tb.sys_if.wdt_reset_req === 1'b1) begin
        reset_req_seen = 1'b1;
        if (!stage2_started) reset_req_early++;
      end else if (reset_req_seen) begin
        reset_req_drop++;
      end
      for (int unsigned i = 0; i < Cfg.num_cmp_harts; i++) begin
        if (u_tb.u_dut.rc_ctrl[i].restart && test != null)
          test.sys_sb.note_restart(i + 1, u_tb.u_dut.rc_ctrl[i].restart_pc);
      end
    end
  end

  // Always-on half: a kick executed at the edge of a stage-1 expiry; the next edge shows the
  // outcome (the expiry's time-out of the monitored hart in STATUS, the count at 0).
  always @(posedge u_tb.clk_aon) begin
    if (u_tb.sys_if.rst_aon_n) begin
      aon_cycle++;
      // Trace of the register writes executed and of the expiries (for reading failures).
      if (traced < MaxTrace && (u_tb.u_dut.u_periph.u_wdt.u_aon.exec_wr ||
                                u_tb.u_dut.u_periph.u_wdt.u_aon.s1_expire ||
                                u_tb.u_dut.u_periph.u_wdt.u_aon.s2_expire)) begin
        traced++;
        idscp_report::info("probe", $sformatf(
                           "aon %0d phase 0x%0h: write %0d reg %0d data 0x%0h, count %0d, %s%s",
                           aon_cycle,
                           cc_phase,
                           u_tb.u_dut.u_periph.u_wdt.u_aon.exec_wr,
                           u_tb.u_dut.u_periph.u_wdt.u_aon.acc_i.idx,
                           u_tb.u_dut.u_periph.u_wdt.u_aon.acc_i.wdata,
                           u_tb.u_dut.u_periph.u_wdt.u_aon.count_q,
                           u_tb.u_dut.u_periph.u_wdt.u_aon.s1_expire ? "stage 1 " : "",
                           u_tb.u_dut.u_periph.u_wdt.u_aon.s2_expire ? "stage 2" : ""
                           ));
      end
      if (check_next_aon) begin
        check_next_aon = 1'b0;
        if (u_tb.u_dut.u_periph.u_wdt.u_aon.count_q != 0 ||
            !u_tb.u_dut.u_periph.u_wdt.u_aon.status_q[WdtIdleHart])
          coincidence_bad++;
      end
      if (u_tb.u_dut.u_periph.u_wdt.u_aon.kick && u_tb.u_dut.u_periph.u_wdt.u_aon.s1_expire &&
          u_tb.u_dut.u_periph.u_wdt.u_aon.monitor_q[WdtIdleHart]) begin
        coincidences++;
        check_next_aon = 1'b1;
        // The expiry's time-out is taken with the flags of this cycle, before the kick clears
        // them.
        if (!u_tb.u_dut.u_periph.u_wdt.u_aon.timeouts[WdtIdleHart]) coincidence_bad++;
      end
    end
  end

  initial begin
    wait (g_env != null);
    test = new("top_wdt", g_env);
    test.run();
    test.finish();
    $finish;
  end

endmodule
