// idscp_top_axi_xtab_probes: probes of the top-level test top_axi_xtab
// (idscp_top_axi_xtab_test). Included in the module tb_top_tests, whose harness instance is u_tb.
// They pass the run controller's restart pulses to the scoreboard (the control core restarts the
// compute harts for their second run). They only watch, and only while top_axi_xtab runs
// (xtab_test is set by make_test()).

localparam idscp_cfg_pkg::cfg_t XtabCfg = `IDSCP_TB_CFG;

idscp_top_sys_test xtab_test = null;

always @(posedge u_tb.clk_core) begin
  if (xtab_test != null && u_tb.sys_if.rst_core_n) begin
    for (int unsigned i = 0; i < XtabCfg.num_cmp_harts; i++) begin
      if (u_tb.u_dut.rc_ctrl[i].restart)
        xtab_test.sys_sb.note_restart(i + 1, u_tb.u_dut.rc_ctrl[i].restart_pc);
    end
  end
end
