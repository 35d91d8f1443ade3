// idscp_top_restart_unc_probes: probes of the top-level tests top_restart_unc and top_itcm_fair
// (idscp_top_restart_unc_test, idscp_top_itcm_fair_test). Included in the module tb_top_tests
// (through idscp_top_tests.svh), whose harness instance is u_tb. Per compute hart they record
// the run controller's restart sequences from its outputs (rc_ctrl of idscp_top): the cycle
// quiesce_req rose (the cycle after the RESTART write, the epoch change), the cycle of the
// restart pulse and the number of pulses, and they pass each pulse to the scoreboard (the next
// record of the hart starts its model at the restart PC). They only watch, and only while one of
// the two tests runs (rc_probe_test is set by make_test()). Cycles are those of the retire
// monitor (idscp_top_env::cycle()). rc_host_mbox_write() writes a mailbox word through the AXI
// subordinate, the model memory and the scoreboard's history of the word first.

localparam idscp_cfg_pkg::cfg_t RcProbeCfg = `IDSCP_TB_CFG;

idscp_top_sys_test rc_probe_test = null;
bit rc_probe_qreq_prev[MaxHarts];
longint unsigned rc_probe_qreq_cycle[MaxHarts];  // last rise of quiesce_req, 0 = none
longint unsigned rc_probe_restart_cycle[MaxHarts];  // last restart pulse, 0 = none
int unsigned rc_probe_restarts[MaxHarts];

function automatic void rc_probe_clear();
  foreach (rc_probe_restarts[h]) begin
    rc_probe_qreq_prev[h] = 1'b0;
    rc_probe_qreq_cycle[h] = 0;
    rc_probe_restart_cycle[h] = 0;
    rc_probe_restarts[h] = 0;
  end
endfunction

always @(posedge u_tb.clk_core) begin
  if (rc_probe_test != null && u_tb.sys_if.rst_core_n) begin
    for (int unsigned i = 0; i < RcProbeCfg.num_cmp_harts; i++) begin
      if (u_tb.u_dut.rc_ctrl[i].quiesce_req && !rc_probe_qreq_prev[i+1])
        rc_probe_qreq_cycle[i+1] = g_env.cycle();
      rc_probe_qreq_prev[i+1] = u_tb.u_dut.rc_ctrl[i].quiesce_req;
      if (u_tb.u_dut.rc_ctrl[i].restart) begin
        rc_probe_restart_cycle[i+1] = g_env.cycle();
        rc_probe_restarts[i+1]++;
        rc_probe_test.sys_sb.note_restart(i + 1, u_tb.u_dut.rc_ctrl[i].restart_pc);
      end
    end
  end
end

// A mailbox word written by the testbench through the AXI subordinate: the model memory and
// the scoreboard's history of the word take the value first, so that the cores' loads of the
// word match the model before and after the write lands.
task automatic rc_host_mbox_write(idscp_top_sys_test t, word_t addr, word_t v);
  word_t wa;
  word_t q[$];
  idscp_axi_pkg::axi_resp_e resp;
  wa = {addr[31:2], 2'b00};
  for (int i = 0; i < 4; i++) t.env.mem.write8(wa + i, v[8*i+:8]);
  if (t.env.sb.mbox_hist.exists(wa)) q = t.env.sb.mbox_hist[wa];
  q.push_back(v);
  t.env.sb.mbox_hist[wa] = q;
  t.env.host.write32(wa, v, resp);
  void'(idscp_report::check(
      resp == idscp_axi_pkg::AXI_RESP_OKAY,
      t.name,
      $sformatf(
          "subordinate write of the mailbox word 0x%08h answered %0d", wa, resp)
  ));
endtask
