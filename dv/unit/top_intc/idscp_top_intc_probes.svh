// idscp_top_intc_probes: probes of the top-level test top_intc (interrupt controller and timer;
// idscp_top_intc_test). Included in the module tb_top_tests, whose harness instance is u_tb. The
// probes watch the full-word stores of the harts on the TCM ports (control core: ccd; compute
// harts: cmpd, both lanes of a doubleword): marker words (the harts' phases) and acknowledge
// words (source, claiming target and count, in order; the control core's zeroing stores are not
// acknowledges; a level source is released at its acknowledge). For the WFI wake latency they
// take, per hart, the first rise of its timer and of its software interrupt line into the core
// and the first interrupt trap of that cause it then retires. They run only while top_intc runs
// (intc_test is set by make_test()). Cycles count clk_core edges after the reset release.

localparam idscp_cfg_pkg::cfg_t IntcCfg = `IDSCP_TB_CFG;
// intc_test.h; the programs built with INTC_BRINGUP_MIN (cc_intc_2, intc_cmp_2) for the bring-up
// configuration (two compute harts, 16 sources, 4 KB TCMs).
localparam bit IntcBringup = IntcCfg.num_cmp_harts == 2;
localparam int unsigned IntcCmpHarts = ((1 << IntcCfg.num_cmp_harts) - 1) << 1;
localparam word_t IntcAckBase = IntcBringup ? 32'h0010_0400 : 32'h0011_0000;
localparam int unsigned IntcAckTargetShift = 8;
localparam int unsigned IntcNumHartsTb = IntcCfg.num_cmp_harts + 1;
localparam int unsigned IntcNumSourcesTb = IntcCfg.irq_sources;
localparam int unsigned IntcAckCountBits = 8;
localparam word_t IntcCauseMsi = 32'h8000_0003;
localparam word_t IntcCauseMti = 32'h8000_0007;

idscp_top_sys_test intc_test = null;
longint unsigned intc_probe_cycle = 0;
word_t intc_mark_value[IntcNumHartsTb];
int unsigned intc_ack_count[IntcNumSourcesTb];
int unsigned intc_ack_foreign[IntcNumSourcesTb];
int unsigned intc_ack_log_src[$];
bit intc_level_active[IntcNumSourcesTb];
bit intc_wake_timer_seen[IntcNumHartsTb];
bit intc_wake_soft_seen[IntcNumHartsTb];
longint unsigned intc_wake_timer[IntcNumHartsTb];
longint unsigned intc_wake_soft[IntcNumHartsTb];
longint unsigned intc_mtip_rise[IntcNumHartsTb];
longint unsigned intc_msip_rise[IntcNumHartsTb];
bit intc_mtip_armed[IntcNumHartsTb];
bit intc_msip_armed[IntcNumHartsTb];
bit intc_mtip_q[IntcNumHartsTb];
bit intc_msip_q[IntcNumHartsTb];

// One full-word store of hart h at address a with data d.
task automatic intc_note_store(int unsigned h, word_t a, word_t d);
  if (a >= MarkBase && a < MarkBase + 4 * IntcNumHartsTb && a - MarkBase == 4 * h)
    intc_mark_value[h] = d;
  if (a >= IntcAckBase && a < IntcAckBase + 4 * IntcNumSourcesTb && d != 0) begin
    int unsigned s = (a - IntcAckBase) / 4;
    intc_ack_count[s]++;
    intc_ack_log_src.push_back(s);
    if ((d >> IntcAckTargetShift) != h || (s % IntcNumHartsTb) != h) intc_ack_foreign[s]++;
    if (intc_level_active[s]) begin
      intc_level_active[s] = 1'b0;
      intc_test.env.irq.set_level(s, 1'b0);
    end
  end
endtask

task automatic intc_note_tcm_write(int unsigned h, idscp_pkg::tcm_req_t r);
  if (r.op != idscp_pkg::TCM_OP_WRITE) return;
  for (int unsigned lane = 0; lane < 2; lane++) begin
    if (r.be[4*lane+:4] == 4'hF)
      intc_note_store(h, {r.addr[31:3], 3'b000} + 4 * lane, r.wdata[32*lane+:32]);
  end
endtask

always @(posedge u_tb.clk_core) begin
  if (intc_test != null) begin
    if (!u_tb.sys_if.rst_core_n) begin
      intc_probe_cycle = 0;
    end else begin
      intc_probe_cycle++;
      if (u_tb.u_dut.ccd_req_valid && u_tb.u_dut.ccd_req_ready)
        intc_note_tcm_write(0, u_tb.u_dut.ccd_req);
      if (u_tb.u_dut.cmpd_req_valid && u_tb.u_dut.cmpd_req_ready)
        intc_note_tcm_write(u_tb.u_dut.cmpd_req.hart, u_tb.u_dut.cmpd_req);
      for (int unsigned h = 0; h < IntcNumHartsTb; h++) begin
        bit mtip;
        bit msip;
        // Assigned, not initialized: an initializer here would run once only.
        mtip = (h == 0) ? u_tb.u_dut.cc_irq.mtip : u_tb.u_dut.cmp_irq[h-1].mtip;
        msip = (h == 0) ? u_tb.u_dut.cc_irq.msip : u_tb.u_dut.cmp_irq[h-1].msip;
        if (mtip && !intc_mtip_q[h] && !intc_wake_timer_seen[h]) begin
          intc_mtip_rise[h]  = intc_probe_cycle;
          intc_mtip_armed[h] = 1'b1;
        end
        if (msip && !intc_msip_q[h] && !intc_wake_soft_seen[h]) begin
          intc_msip_rise[h]  = intc_probe_cycle;
          intc_msip_armed[h] = 1'b1;
        end
        intc_mtip_q[h] = mtip;
        intc_msip_q[h] = msip;
      end
      // Interrupt traps retired in this cycle.
      if (u_tb.retire_if.cc.valid && u_tb.retire_if.cc.trap)
        intc_note_trap(0, u_tb.retire_if.cc.cause);
      if (u_tb.retire_if.cmp.valid && u_tb.retire_if.cmp.trap)
        intc_note_trap(u_tb.retire_if.cmp.hart, u_tb.retire_if.cmp.cause);
    end
  end
end

function automatic void intc_note_trap(int unsigned h, word_t cause);
  if (h >= IntcNumHartsTb) return;
  if (cause == IntcCauseMti && intc_mtip_armed[h]) begin
    intc_mtip_armed[h] = 1'b0;
    intc_wake_timer_seen[h] = 1'b1;
    intc_wake_timer[h] = intc_probe_cycle - intc_mtip_rise[h];
  end
  if (cause == IntcCauseMsi && intc_msip_armed[h]) begin
    intc_msip_armed[h] = 1'b0;
    intc_wake_soft_seen[h] = 1'b1;
    intc_wake_soft[h] = intc_probe_cycle - intc_msip_rise[h];
  end
endfunction

initial begin
  for (int unsigned h = 0; h < IntcNumHartsTb; h++) begin
    intc_mark_value[h] = '0;
    intc_wake_timer_seen[h] = 1'b0;
    intc_wake_soft_seen[h] = 1'b0;
    intc_mtip_armed[h] = 1'b0;
    intc_msip_armed[h] = 1'b0;
    intc_mtip_q[h] = 1'b0;
    intc_msip_q[h] = 1'b0;
  end
  foreach (intc_ack_count[s]) begin
    intc_ack_count[s] = 0;
    intc_ack_foreign[s] = 0;
    intc_level_active[s] = 1'b0;
  end
end
