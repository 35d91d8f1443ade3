// idscp_tb_axis_if: the AXI4 subordinate port of idscp_top (the testbench is the SoC host).
// Protocol assertions: response channels hold valid and payload until ready.
interface idscp_tb_axis_if (
    input logic clk,
    input logic rst_n
);

  logic                    aw_valid;
  logic                    aw_ready;
  idscp_axi_pkg::axis_ax_t aw;
  logic                    w_valid;
  logic                    w_ready;
  idscp_axi_pkg::axis_w_t  w;
  logic                    b_valid;
  logic                    b_ready;
  idscp_axi_pkg::axis_b_t  b;
  logic                    ar_valid;
  logic                    ar_ready;
  idscp_axi_pkg::axis_ax_t ar;
  logic                    r_valid;
  logic                    r_ready;
  idscp_axi_pkg::axis_r_t  r;

  clocking cb @(posedge clk);
    default input #1step;
    input aw_valid, aw_ready, w_valid, w_ready, b_valid, b_ready, b;
    input ar_valid, ar_ready, r_valid, r_ready, r;
  endclocking

  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid && !b_ready |=> b_valid && $stable(
      b
  ))
  else $error("AXI subordinate: B valid or payload changed before BREADY");
  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid && !r_ready |=> r_valid && $stable(
      r
  ))
  else $error("AXI subordinate: R valid or payload changed before RREADY");
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {aw_ready, w_ready, b_valid, ar_ready, r_valid}
  ))
  else $error("AXI subordinate: unknown handshake signal");

endinterface
