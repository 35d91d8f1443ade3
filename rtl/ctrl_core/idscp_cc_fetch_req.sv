// idscp_cc_fetch_req: request payloads of the control core's fetch ports (ITCM and uncached
// external memory) for the block at fetch_addr_i.
// Function: formats the TCM read of a 64-bit block and the single-beat external read. The
// external request's privilege is the current mode when the request is first presented; a
// request presented and not granted keeps the value it was presented with (valid/ready rule:
// the payload is stable until the grant), even when a trap or MRET changes the mode meanwhile
// (such a request belongs to the old stream and is dropped on return).
// Latency: combinational payloads; one flop pair (held privilege and its hold flag).
// Handshakes: the ports' valid and ready are observed, not driven.
`include "idscp_assert.svh"

module idscp_cc_fetch_req #(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    // Block address and current mode
    input  idscp_pkg::addr_t    fetch_addr_i,
    input  logic                priv_m_i,
    // Handshake of the external port (payload hold)
    input  logic                imem_req_valid_i,
    input  logic                imem_req_ready_i,
    // Request payloads
    output idscp_pkg::tcm_req_t itcm_req_o,
    output idscp_pkg::mem_req_t imem_req_o,
    // Voter disagreement of the flops
    output logic                tmr_err_o
);

  import idscp_pkg::*;

  `IDSCP_STATIC_ASSERT(g_cfg_check, idscp_cfg_pkg::cfg_check(Cfg),
                       "idscp_cc_fetch_req: illegal Cfg")

  localparam logic [1:0] BlockSizeLog2 = 2'd3;  // 8-byte beat

  logic imem_hold_q;
  logic imem_priv_q;
  logic imem_priv;
  logic [1:0] err;

  // A request presented and not granted keeps its privilege in the next cycle.
  assign imem_priv = imem_hold_q ? imem_priv_q : priv_m_i;

  idscp_tmr_reg #(
      .Width(1)
  ) u_imem_hold_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(imem_req_valid_i && !imem_req_ready_i),
      .q_o(imem_hold_q),
      .err_o(err[0])
  );
  idscp_tmr_reg #(
      .Width(1)
  ) u_imem_priv_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(imem_priv),
      .q_o(imem_priv_q),
      .err_o(err[1])
  );

  assign tmr_err_o = |err;

  always_comb begin
    itcm_req_o = '0;
    itcm_req_o.master = TCM_MST_CC;
    itcm_req_o.hart = CtrlHartId;
    itcm_req_o.addr = fetch_addr_i;
    itcm_req_o.op = TCM_OP_READ;
    itcm_req_o.amo = AMO_SWAP;
    itcm_req_o.be = '1;
  end

  always_comb begin
    imem_req_o = '0;
    imem_req_o.src = MEM_SRC_CC_I;
    imem_req_o.hart = CtrlHartId;
    imem_req_o.addr = fetch_addr_i;
    imem_req_o.write = 1'b0;
    imem_req_o.burst = 1'b0;
    imem_req_o.size = BlockSizeLog2;
    imem_req_o.privileged = imem_priv;
    imem_req_o.instr = 1'b1;
  end

  `IDSCP_ASSERT(PrivHeld, (imem_req_valid_i && !imem_req_ready_i) |=> imem_hold_q, clk_i, rst_ni)

endmodule
