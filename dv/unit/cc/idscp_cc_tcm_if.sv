// idscp_cc_tcm_if: one TCM port of the control core (requester side seen from the testbench).
interface idscp_cc_tcm_if (
    input logic clk_i
);
  logic req_valid;
  logic req_ready;
  idscp_pkg::tcm_req_t req;
  logic rsp_valid;
  idscp_pkg::tcm_rsp_t rsp;
  // Raw copy of the read, one cycle before the response
  logic raw_valid;
  idscp_pkg::dword_t raw_rdata;
  logic raw_syn;
endinterface
