// idscp_top_rtm_rollback_probes: probes of top_rtm_rollback (idscp_top_rtm_rollback_test).
// Included in the module tb_top_tests, whose harness instance is u_tb; they run only while the
// test runs (rtm_rb_on, set by the test). The recovery and redundant-thread probes
// (idscp_top_rcv_probes.svh, idscp_top_rtm_probes.svh) run beside them.
// * Every compute record of harts 1 and 2 (the pair), with its cycle, rollback flag and register
//   write: the test finds the register that a parity injection hit and the records of the
//   trailing hart between its last rollback and an escalation (with the record itself, whose
//   kind tells whether it consumes an LVQ entry).
// * From an uncorrected recovery event of hart 2 (the escalation of pair (1,2)) until each
//   hart's next restart pulse: per hart of the pair its records after the event's cycle and the
//   cycles in which rc_status shows it running (an escalation stops both harts).
// * The stimulus of the escalation: while rtm_rb_stuck is set, read port A of hart 2's register
//   file reports a parity error for every register but x0 (a permanent fault by force: the
//   rollback's restore writes cannot repair it; the injection block of the EMU makes one flip
//   per arm, not a permanent fault).
// Cycles are rcv_cycle's (clk_core edges after the reset release).

typedef struct {
  longint unsigned cycle;
  int unsigned hart;
  bit rollback;
  bit rd_we;
  int unsigned rd;
  idscp_pkg::retire_t r;
} rtm_rb_rec_t;

bit rtm_rb_on = 1'b0;
bit rtm_rb_stuck = 1'b0;
rtm_rb_rec_t rtm_rb_recs[$];
longint unsigned rtm_rb_esc_cycle = 0;
bit rtm_rb_esc_open[3];
int unsigned rtm_rb_esc_recs[3];
int unsigned rtm_rb_esc_running[3];

function automatic void rtm_rb_probe_clear();
  rtm_rb_recs.delete();
  rtm_rb_esc_cycle = 0;
  foreach (rtm_rb_esc_open[h]) begin
    rtm_rb_esc_open[h] = 1'b0;
    rtm_rb_esc_recs[h] = 0;
    rtm_rb_esc_running[h] = 0;
  end
endfunction

always @(posedge u_tb.clk_core) begin
  if (rtm_rb_on && u_tb.sys_if.rst_core_n) begin
    // rcv_cycle is advanced by the recovery probes at this edge; the order of the two blocks
    // does not matter here: every cycle below is compared only with others of this block.
    if (u_tb.retire_if.cmp.valid === 1'b1 &&
        (u_tb.retire_if.cmp.hart == 1 || u_tb.retire_if.cmp.hart == 2)) begin
      rtm_rb_rec_t r;
      r.cycle = rcv_cycle;
      r.hart = u_tb.retire_if.cmp.hart;
      r.rollback = u_tb.retire_if.cmp.rollback === 1'b1;
      r.rd_we = !u_tb.retire_if.cmp.trap && u_tb.retire_if.cmp.rd_we === 1'b1;
      r.rd = u_tb.retire_if.cmp.rd;
      r.r = u_tb.retire_if.cmp;
      rtm_rb_recs.push_back(r);
      if (rtm_rb_esc_open[r.hart]) rtm_rb_esc_recs[r.hart]++;
    end
    for (int unsigned h = 1; h <= 2; h++) begin
      if (rtm_rb_esc_open[h] && u_tb.u_dut.rc_status[h-1].running) rtm_rb_esc_running[h]++;
      if (u_tb.u_dut.rc_ctrl[h-1].restart) rtm_rb_esc_open[h] = 1'b0;
    end
    for (int unsigned p = 0; p < idscp_pkg::NumErrPorts; p++) begin
      if (u_tb.u_dut.u_periph.u_emu.events_i[p].valid &&
          u_tb.u_dut.u_periph.u_emu.events_i[p].src == idscp_pkg::ERR_SRC_RCV &&
          u_tb.u_dut.u_periph.u_emu.events_i[p].sev == idscp_pkg::SEV_UNCORRECTED &&
          u_tb.u_dut.u_periph.u_emu.events_i[p].hart == 2 && rtm_rb_esc_cycle == 0) begin
        rtm_rb_esc_cycle   = rcv_cycle;
        rtm_rb_esc_open[1] = 1'b1;
        rtm_rb_esc_open[2] = 1'b1;
      end
    end
  end
end

// Permanent parity fault of hart 2's register-file read port A while rtm_rb_stuck is set.
always @(rtm_rb_stuck) begin
  if (rtm_rb_stuck)
    force u_tb.u_dut.u_cmp.u_cp.g_hart[1].u_rf.perr_a_o =
        (u_tb.u_dut.u_cmp.u_cp.g_hart[1].u_rf.raddr_a_i != '0);
  else release u_tb.u_dut.u_cmp.u_cp.g_hart[1].u_rf.perr_a_o;
end
