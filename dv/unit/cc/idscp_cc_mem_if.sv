// idscp_cc_mem_if: one memory port of the control core towards the AXI manager.
interface idscp_cc_mem_if (
    input logic clk_i
);
  logic req_valid;
  logic req_ready;
  idscp_pkg::mem_req_t req;
  logic rsp_valid;
  idscp_pkg::mem_rsp_t rsp;
endinterface
