// idscp_cc_ctrl_if: reset, boot, interrupt, timer, debug and status signals of the control core,
// plus the upset-injection handshake between the test classes and the top module.
interface idscp_cc_ctrl_if (
    input logic clk_i
);
  logic                           rst_n = 1'b0;  // reset asserted from time 0
  idscp_pkg::addr_t               boot_addr;
  logic                           fetch_enable;
  idscp_pkg::hart_irq_t           irq;
  logic                    [63:0] mtime;
  idscp_pkg::dbg_req_t            dbg_req;
  idscp_pkg::dbg_rsp_t            dbg_rsp;
  idscp_pkg::dbg_trigger_t [ 3:0] dbg_trig;
  idscp_pkg::retire_t             retire;
  idscp_pkg::err_event_t          err;
  logic                    [31:0] voter_count;
  logic                           bus_err;  // error response of a posted register-bus store
  longint unsigned                cycle;  // cycle counter of the testbench
  // Upset injection (performed by the top module with force/release).
  bit                             upset_enable;
  int unsigned                    upset_interval;  // cycles between injections
  int unsigned                    upset_count;  // injections performed
  int unsigned                    upset_regs;  // entries in the path table
endinterface
