// idscp_top_wdt_reboot_probes: probes of the top-level test top_wdt_reboot
// (idscp_top_wdt_reboot_test). Included in the module tb_top_tests, whose harness instance is
// u_tb. While the test runs (wdt_reboot_test is set by make_test()) they log, for reading
// failures, the first WdtRbMaxLog requests of the watchdog block and their responses (cycle,
// write, offset, error, read data) and the control core's traps (cycle, mcause, mtval from the
// retire record); the test prints the log when it fails. They only watch.

localparam int unsigned WdtRbMaxLog = 24;

idscp_top_sys_test wdt_reboot_test = null;
longint unsigned wdt_rb_cycle = 0;
string wdt_rb_log[$];

always @(posedge u_tb.clk_core) begin
  if (wdt_reboot_test != null) begin
    wdt_rb_cycle++;
    if (wdt_rb_log.size() < WdtRbMaxLog) begin
      if (u_tb.u_dut.u_periph.blk_req_valid[idscp_regmap_pkg::BLK_WDT] &&
          u_tb.u_dut.u_periph.blk_req_ready[idscp_regmap_pkg::BLK_WDT]) begin
        idscp_pkg::rb_req_t r;
        r = u_tb.u_dut.u_periph.blk_req[idscp_regmap_pkg::BLK_WDT];
        wdt_rb_log.push_back($sformatf(
                             "cycle %0d: WDT request %s offset 0x%03h master %0d",
                             wdt_rb_cycle,
                             r.write ? "W" : "R",
                             r.addr[11:0],
                             r.master
                             ));
      end
      if (u_tb.u_dut.u_periph.blk_rsp_valid[idscp_regmap_pkg::BLK_WDT])
        wdt_rb_log.push_back($sformatf(
                             "cycle %0d: WDT response error %0b rdata 0x%08h",
                             wdt_rb_cycle,
                             u_tb.u_dut.u_periph.blk_rsp[idscp_regmap_pkg::BLK_WDT].error,
                             u_tb.u_dut.u_periph.blk_rsp[idscp_regmap_pkg::BLK_WDT].rdata
                             ));
      if (u_tb.retire_if.cc.valid && u_tb.retire_if.cc.trap)
        wdt_rb_log.push_back($sformatf(
                             "cycle %0d: control-core trap cause 0x%0h pc 0x%08h addr 0x%08h",
                             wdt_rb_cycle,
                             u_tb.retire_if.cc.cause,
                             u_tb.retire_if.cc.pc,
                             u_tb.retire_if.cc.mem_addr
                             ));
    end
  end
end
