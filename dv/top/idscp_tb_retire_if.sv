// idscp_tb_retire_if: the retire records of both cores, sampled by the retire monitor.
interface idscp_tb_retire_if (
    input logic clk,
    input logic rst_n
);

  idscp_pkg::retire_t cc;
  idscp_pkg::retire_t cmp;

  clocking cb @(posedge clk);
    default input #1step;
    input cc, cmp, rst_n;
  endclocking

  a_cc_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(cc.valid))
  else $error("retire: unknown control-core retire valid");
  a_cmp_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(cmp.valid))
  else $error("retire: unknown compute retire valid");
  a_cmp_hart :
  assert property (@(posedge clk) disable iff (!rst_n) cmp.valid |-> cmp.hart != '0)
  else $error("retire: compute retire record with hart id 0");

endinterface
