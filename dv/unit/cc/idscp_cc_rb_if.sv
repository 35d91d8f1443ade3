// idscp_cc_rb_if: one register-bus port of the control core (shared or private segment).
interface idscp_cc_rb_if (
    input logic clk_i
);
  logic req_valid;
  logic req_ready;
  idscp_pkg::rb_req_t req;
  logic rsp_valid;
  idscp_pkg::rb_rsp_t rsp;
endinterface
