// idscp_tb_axim_if: the AXI4 manager port of idscp_top (the testbench is the memory).
// Inputs of the testbench are sampled through the clocking block (values before the edge);
// the memory agent drives its outputs with nonblocking assignments right after the edge.
// Protocol assertions: request channels hold valid and payload until ready; the manager keeps
// RREADY and BREADY high.
interface idscp_tb_axim_if (
    input logic clk,
    input logic rst_n
);

  logic                    aw_valid;
  logic                    aw_ready;
  idscp_axi_pkg::axim_ax_t aw;
  logic                    w_valid;
  logic                    w_ready;
  idscp_axi_pkg::axim_w_t  w;
  logic                    b_valid;
  logic                    b_ready;
  idscp_axi_pkg::axim_b_t  b;
  logic                    ar_valid;
  logic                    ar_ready;
  idscp_axi_pkg::axim_ax_t ar;
  logic                    r_valid;
  logic                    r_ready;
  idscp_axi_pkg::axim_r_t  r;

  clocking cb @(posedge clk);
    default input #1step;
    input aw_valid, aw_ready, aw, w_valid, w_ready, w, b_valid, b_ready, b;
    input ar_valid, ar_ready, ar, r_valid, r_ready, r;
  endclocking

  property p_hold(logic valid, logic ready, logic [255:0] payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  a_aw_hold :
  assert property (p_hold(aw_valid, aw_ready, 256'(aw)))
  else $error("AXI manager: AW valid or payload changed before AWREADY");
  a_w_hold :
  assert property (p_hold(w_valid, w_ready, 256'(w)))
  else $error("AXI manager: W valid or payload changed before WREADY");
  a_ar_hold :
  assert property (p_hold(ar_valid, ar_ready, 256'(ar)))
  else $error("AXI manager: AR valid or payload changed before ARREADY");
  a_ready_high :
  assert property (@(posedge clk) disable iff (!rst_n) r_ready && b_ready)
  else $error("AXI manager: RREADY and BREADY must stay high");
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({aw_valid, w_valid, ar_valid}))
  else $error("AXI manager: unknown valid");

endinterface
