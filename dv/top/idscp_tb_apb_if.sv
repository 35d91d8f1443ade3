// idscp_tb_apb_if: the APB4 debug port of idscp_top (the testbench is the APB requester).
interface idscp_tb_apb_if (
    input logic clk,
    input logic rst_n
);

  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic        pready;
  logic [31:0] prdata;
  logic        pslverr;

  clocking cb @(posedge clk);
    default input #1step;
    input pready, prdata, pslverr;
  endclocking

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable |-> !$isunknown(pready))
  else $error("APB: unknown PREADY in the access phase");

endinterface
