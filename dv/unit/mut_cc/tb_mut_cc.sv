// tb_mut_cc: control-core unit test mut_cc (dv/unit/mut_cc/idscp_mut_cc_pkg.sv): directed
// checks of the c.addi4spn immediate and of early TCM loads of bytes and halfwords. The harness
// is the one of dv/unit/cc/tb_cc.sv without the upset injector: idscp_cc_core with the
// configuration of the build, the interfaces of its ports, the clock, the cycle counter and
// mtime. A cycle watchdog ends a hung simulation as a failure.
`include "idscp_tb_cfg.svh"

module tb_mut_cc;

  import idscp_cc_tb_pkg::*;

  localparam idscp_cfg_pkg::cfg_t Cfg = `IDSCP_TB_CFG;
  localparam longint unsigned WatchdogCycles = 1_000_000;

  logic clk;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  idscp_cc_ctrl_if u_ctrl_if (.clk_i(clk));
  idscp_cc_tcm_if u_itcm_if (.clk_i(clk));
  idscp_cc_tcm_if u_dtcm_if (.clk_i(clk));
  idscp_cc_mem_if u_imem_if (.clk_i(clk));
  idscp_cc_mem_if u_dmem_if (.clk_i(clk));
  idscp_cc_rb_if u_rbs_if (.clk_i(clk));
  idscp_cc_rb_if u_rbp_if (.clk_i(clk));

  initial u_ctrl_if.cycle = 0;
  always @(posedge clk) begin
    u_ctrl_if.cycle <= u_ctrl_if.cycle + 1;
    u_ctrl_if.mtime <= u_ctrl_if.cycle + 1;
  end

  idscp_cc_core #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (u_ctrl_if.rst_n),
      .boot_addr_i     (u_ctrl_if.boot_addr),
      .fetch_enable_i  (u_ctrl_if.fetch_enable),
      .itcm_req_valid_o(u_itcm_if.req_valid),
      .itcm_req_ready_i(u_itcm_if.req_ready),
      .itcm_req_o      (u_itcm_if.req),
      .itcm_rsp_valid_i(u_itcm_if.rsp_valid),
      .itcm_rsp_i      (u_itcm_if.rsp),
      .itcm_raw_valid_i(u_itcm_if.raw_valid),
      .itcm_raw_rdata_i(u_itcm_if.raw_rdata),
      .itcm_raw_syn_i  (u_itcm_if.raw_syn),
      .imem_req_valid_o(u_imem_if.req_valid),
      .imem_req_ready_i(u_imem_if.req_ready),
      .imem_req_o      (u_imem_if.req),
      .imem_rsp_valid_i(u_imem_if.rsp_valid),
      .imem_rsp_i      (u_imem_if.rsp),
      .dtcm_req_valid_o(u_dtcm_if.req_valid),
      .dtcm_req_ready_i(u_dtcm_if.req_ready),
      .dtcm_req_o      (u_dtcm_if.req),
      .dtcm_rsp_valid_i(u_dtcm_if.rsp_valid),
      .dtcm_rsp_i      (u_dtcm_if.rsp),
      .dtcm_raw_valid_i(u_dtcm_if.raw_valid),
      .dtcm_raw_rdata_i(u_dtcm_if.raw_rdata),
      .dtcm_raw_syn_i  (u_dtcm_if.raw_syn),
      .dmem_req_valid_o(u_dmem_if.req_valid),
      .dmem_req_ready_i(u_dmem_if.req_ready),
      .dmem_req_o      (u_dmem_if.req),
      .dmem_rsp_valid_i(u_dmem_if.rsp_valid),
      .dmem_rsp_i      (u_dmem_if.rsp),
      .rbs_req_valid_o (u_rbs_if.req_valid),
      .rbs_req_ready_i (u_rbs_if.req_ready),
      .rbs_req_o       (u_rbs_if.req),
      .rbs_rsp_valid_i (u_rbs_if.rsp_valid),
      .rbs_rsp_i       (u_rbs_if.rsp),
      .rbp_req_valid_o (u_rbp_if.req_valid),
      .rbp_req_ready_i (u_rbp_if.req_ready),
      .rbp_req_o       (u_rbp_if.req),
      .rbp_rsp_valid_i (u_rbp_if.rsp_valid),
      .rbp_rsp_i       (u_rbp_if.rsp),
      .irq_i           (u_ctrl_if.irq),
      .mtime_i         (u_ctrl_if.mtime),
      .dbg_req_i       (u_ctrl_if.dbg_req),
      .dbg_rsp_o       (u_ctrl_if.dbg_rsp),
      .dbg_trig_i      (u_ctrl_if.dbg_trig),
      .retire_o        (u_ctrl_if.retire),
      .bus_err_o       (u_ctrl_if.bus_err),
      .err_o           (u_ctrl_if.err),
      .voter_count_o   (u_ctrl_if.voter_count)
  );
  idscp_cc_env env;

  initial begin
    idscp_mut_cc_pkg::idscp_mut_cc_test test;
    env = new("cc_env", Cfg, u_ctrl_if, u_itcm_if, u_dtcm_if, u_imem_if, u_dmem_if, u_rbs_if,
              u_rbp_if);
    test = new(env);
    env.run();
    test.run();
    test.finish();
    $finish;
  end

  initial begin
    wait (u_ctrl_if.cycle >= WatchdogCycles);
    idscp_dv_pkg::idscp_report::fatal("tb_mut_cc", "cycle watchdog expired");
  end

endmodule
