// idscp_rb_stub: register-bus responder for a register block that is not present.
// Accepts every request (ready is constantly high) and answers each one in the next cycle with
// error = 1 and rdata = 0, so that a requester sees an access fault instead of a hang.
// Latency: response one cycle after acceptance. Handshake: valid/ready request, valid response.
`include "idscp_assert.svh"

module idscp_rb_stub #(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain
) (
    input logic clk_i,
    input logic rst_ni,

    // Register-bus responder port
    input  logic               rb_req_valid_i,
    output logic               rb_req_ready_o,
    input  idscp_pkg::rb_req_t rb_req_i,
    output logic               rb_rsp_valid_o,
    output idscp_pkg::rb_rsp_t rb_rsp_o
);

  `IDSCP_STATIC_ASSERT(gen_cfg_check, idscp_cfg_pkg::cfg_check(Cfg), "illegal configuration")

  logic rsp_valid_q;

  assign rb_req_ready_o = 1'b1;
  assign rb_rsp_o = '{rdata: '0, error: 1'b1};
  assign rb_rsp_valid_o = rsp_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= rb_req_valid_i;
    end
  end

  // The request content does not matter: every access is answered with an error.
  logic unused_req;
  assign unused_req = ^rb_req_i;

  `IDSCP_ASSERT_HANDSHAKE(a_req_hs, rb_req_valid_i, rb_req_ready_o, rb_req_i, clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(a_rsp_valid_known, rsp_valid_q, clk_i, rst_ni)

endmodule
