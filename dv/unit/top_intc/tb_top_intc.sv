// tb_top_intc: interrupt controller and timer at the top level (idscp_top_intc_test). The probes
// watch the full-word stores of the harts on the TCM ports (control core: ccd; compute harts:
// cmpd, both lanes of a doubleword): marker words (the harts' phases) and acknowledge words
// (source, claiming target and count, in order; the control core's zeroing stores are not
// acknowledges; a level source is released at its acknowledge). For the WFI wake latency they
// take, per hart, the first rise of its timer and of its software interrupt line into the core
// and the first interrupt trap of that cause it then retires. Cycles count clk_core edges after
// the reset release.
module tb_top_intc;

  import idscp_dv_pkg::*;
  import idscp_ref_pkg::*;
  import idscp_agents_pkg::*;
  import idscp_top_tb_pkg::*;

  localparam idscp_cfg_pkg::cfg_t Cfg = `IDSCP_TB_CFG;
  // intc_test.h
  localparam int unsigned IntcCmpHarts = 32'h1E;
  localparam word_t IntcAckBase = 32'h0011_0000;
  localparam int unsigned IntcAckTargetShift = 8;
  localparam int unsigned NumHartsTb = 5;
  localparam int unsigned NumSourcesTb = 64;
  localparam int unsigned AckCountBits = 8;
  localparam word_t CauseMsi = 32'h8000_0003;
  localparam word_t CauseMti = 32'h8000_0007;

  longint unsigned probe_cycle = 0;
  word_t mark_value[NumHartsTb];
  int unsigned ack_count[NumSourcesTb];
  int unsigned ack_foreign[NumSourcesTb];
  int unsigned ack_log_src[$];
  bit level_active[NumSourcesTb];
  bit wake_timer_seen[NumHartsTb];
  bit wake_soft_seen[NumHartsTb];
  longint unsigned wake_timer[NumHartsTb];
  longint unsigned wake_soft[NumHartsTb];
  longint unsigned mtip_rise[NumHartsTb];
  longint unsigned msip_rise[NumHartsTb];
  bit mtip_armed[NumHartsTb];
  bit msip_armed[NumHartsTb];
  bit mtip_q[NumHartsTb];
  bit msip_q[NumHartsTb];

  `include "idscp_top_sys_sb.sv"
  `include "idscp_top_sys_test.sv"
  `include "idscp_top_intc_test.sv"

idscp_top_intc_test test;

  tb_top u_tb ();

  // One full-word store of hart h at address a with data d.
  task automatic note_store(int unsigned h, word_t a, word_t d);
    if (a >= MarkBase && a < MarkBase + 4 * NumHartsTb && a - MarkBase == 4 * h) mark_value[h] = d;
    if (a >= IntcAckBase && a < IntcAckBase + 4 * NumSourcesTb && d != 0) begin
      int unsigned s = (a - IntcAckBase) / 4;
      ack_count[s]++;
      ack_log_src.push_back(s);
      if ((d >> IntcAckTargetShift) != h || (s % NumHartsTb) != h) ack_foreign[s]++;
      if (level_active[s] && test != null) begin
        level_active[s] = 1'b0;
        test.env.irq.set_level(s, 1'b0);
      end
    end
  endtask

  task automatic note_tcm_write(int unsigned h, idscp_pkg::tcm_req_t r);
    if (r.op != idscp_pkg::TCM_OP_WRITE) return;
    for (int unsigned lane = 0; lane < 2; lane++) begin
      if (r.be[4*lane+:4] == 4'hF)
        note_store(h, {r.addr[31:3], 3'b000} + 4 * lane, r.wdata[32*lane+:32]);
    end
  endtask

  always @(posedge u_tb.clk_core) begin
    if (!u_tb.sys_if.rst_core_n) begin
      probe_cycle = 0;
    end else begin
      probe_cycle++;
      if (u_tb.u_dut.ccd_req_valid && u_tb.u_dut.ccd_req_ready)
        note_tcm_write(0, u_tb.u_dut.ccd_req);
      if (u_tb.u_dut.cmpd_req_valid && u_tb.u_dut.cmpd_req_ready)
        note_tcm_write(u_tb.u_dut.cmpd_req.hart, u_tb.u_dut.cmpd_req);
      for (int unsigned h = 0; h < NumHartsTb; h++) begin
        bit mtip;
        bit msip;
        // Assigned, not initialized: an initializer here would run once only.
        mtip = (h == 0) ? u_tb.u_dut.cc_irq.mtip : u_tb.u_dut.cmp_irq[h-1].mtip;
        msip = (h == 0) ? u_tb.u_dut.cc_irq.msip : u_tb.u_dut.cmp_irq[h-1].msip;
        if (mtip && !mtip_q[h] && !wake_timer_seen[h]) begin
          mtip_rise[h]  = probe_cycle;
          mtip_armed[h] = 1'b1;
        end
        if (msip && !msip_q[h] && !wake_soft_seen[h]) begin
          msip_rise[h]  = probe_cycle;
          msip_armed[h] = 1'b1;
        end
        mtip_q[h] = mtip;
        msip_q[h] = msip;
      end
      // Interrupt traps retired in this cycle.
      if (u_tb.retire_if.cc.valid && u_tb.retire_if.cc.trap) note_trap(0, u_tb.retire_if.cc.cause);
      if (u_tb.retire_if.cmp.valid && u_tb.retire_if.cmp.trap)
        note_trap(u_tb.retire_if.cmp.hart, u_tb.retire_if.cmp.cause);
    end
  end

  function automatic void note_trap(int unsigned h, word_t cause);
    if (h >= NumHartsTb) return;
    if (cause == CauseMti && mtip_armed[h]) begin
      mtip_armed[h] = 1'b0;
      wake_timer_seen[h] = 1'b1;
      wake_timer[h] = probe_cycle - mtip_rise[h];
    end
    if (cause == CauseMsi && msip_armed[h]) begin
      msip_armed[h] = 1'b0;
      wake_soft_seen[h] = 1'b1;
      wake_soft[h] = probe_cycle - msip_rise[h];
    end
  endfunction

  initial begin
    for (int unsigned h = 0; h < NumHartsTb; h++) begin
      mark_value[h] = '0;
      wake_timer_seen[h] = 1'b0;
      wake_soft_seen[h] = 1'b0;
      mtip_armed[h] = 1'b0;
      msip_armed[h] = 1'b0;
      mtip_q[h] = 1'b0;
      msip_q[h] = 1'b0;
    end
    foreach (ack_count[s]) begin
      ack_count[s] = 0;
      ack_foreign[s] = 0;
      level_active[s] = 1'b0;
    end
    wait (g_env != null);
    test = new("top_intc", g_env);
    test.run();
    test.finish();
    $finish;
  end

endmodule
