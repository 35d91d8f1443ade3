// idscp_dc_rslot: response slot of the load-store unit for TCM loads answered after W.
// Function: a W-stage TCM load that answered rsp_next (sent with lsu_req_slot_i, accepted by the
// TCM in M) and that the pipeline commits returns its aligned TCM data in a second lsu_rsp one
// cycle after W; a poisoned or failed TCM read answers a load access fault. The pipeline sends
// nothing behind a slot load, so that cycle has no W-stage response.
// Latency: the slot response is valid in the cycle after the commit, with the TCM's read data of
// that cycle (the TCM answers two cycles after accepting in M).
// Handshakes: responses are never back-pressured; lsu_commit is passed to W except in the slot
// response cycle (W then holds no pipeline request).
`include "idscp_assert.svh"

module idscp_dc_rslot #(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain,
    localparam int unsigned N = Cfg.num_cmp_harts,
    localparam int unsigned HIdxW = (N > 1) ? $clog2(N) : 1
) (
    // Clock and reset
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    // W stage: response, rsp_next, request
    input  logic                                   w_rsp_valid_i,
    input  idscp_cmp_pkg::lsu_rsp_t                w_rsp_i,
    input  logic                                   w_rsp_next_i,
    input  idscp_cmp_pkg::lsu_req_t                w_req_i,
    input  logic                       [HIdxW-1:0] w_hidx_i,
    // M stage: a pipeline request (checked against the slot)
    input  logic                                   m_pipe_i,
    // Pipeline: response and commit
    output logic                                   lsu_rsp_valid_o,
    output idscp_cmp_pkg::lsu_rsp_t                lsu_rsp_o,
    output logic                                   lsu_rsp_next_o,
    input  logic                                   lsu_commit_valid_i,
    input  idscp_cmp_pkg::lsu_commit_t             lsu_commit_i,
    output logic                                   w_commit_valid_o,
    // TCM responses: read data, and the X-load response routing
    input  idscp_pkg::tcm_rsp_t                    tcm_rsp_i,
    input  logic                                   tcm_xrsp_valid_i,
    input  logic                       [HIdxW-1:0] tcm_xrsp_idx_i,
    // Slot response pending (idle of its hart)
    output logic                                   r2_valid_o,
    output logic                       [HIdxW-1:0] r2_hidx_o
);

  import idscp_pkg::*;
  import idscp_dc_pkg::*;
  import idscp_cmp_pkg::*;
  import idscp_riscv_pkg::*;

  `IDSCP_STATIC_ASSERT(g_cfg_check, idscp_cfg_pkg::cfg_check(Cfg), "idscp_dc_rslot: bad Cfg")

  logic                 r2_valid_q;
  hart_id_t             r2_hart_q;
  logic     [HIdxW-1:0] r2_hidx_q;
  logic     [      2:0] r2_off_q;
  logic     [      1:0] r2_size_q;
  logic                 r2_unsigned_q;
  logic                 r2_bad;
  lsu_rsp_t             r2_rsp;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r2_valid_q <= 1'b0;
    end else begin
      r2_valid_q <= w_rsp_next_i && lsu_commit_valid_i && lsu_commit_i.commit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_rsp_next_i) begin
      r2_hart_q     <= w_req_i.hart;
      r2_hidx_q     <= w_hidx_i;
      r2_off_q      <= w_req_i.addr[2:0];
      r2_size_q     <= w_req_i.size;
      r2_unsigned_q <= w_req_i.is_unsigned;
    end
  end

  // A poisoned or failed TCM read is a load access fault (as on the parked path).
  assign r2_bad = tcm_rsp_i.poison || tcm_rsp_i.error;
  always_comb begin
    r2_rsp = '0;
    r2_rsp.hart = r2_hart_q;
    r2_rsp.status = r2_bad ? LSU_FAULT : LSU_DONE;
    r2_rsp.rdata = r2_bad ? '0 : load_align(tcm_rsp_i.rdata, r2_off_q, r2_size_q, r2_unsigned_q);
    r2_rsp.cause = EXC_LOAD_ACCESS;
  end

  // The pipeline has nothing behind a slot load: W holds no pipeline request in the r2 cycle.
  assign lsu_rsp_valid_o = w_rsp_valid_i || r2_valid_q;
  assign lsu_rsp_o = r2_valid_q ? r2_rsp : w_rsp_i;
  assign lsu_rsp_next_o = w_rsp_next_i;
  assign w_commit_valid_o = lsu_commit_valid_i && !r2_valid_q;
  assign r2_valid_o = r2_valid_q;
  assign r2_hidx_o = r2_hidx_q;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  `IDSCP_ASSERT_KNOWN(a_rsp_valid_known, lsu_rsp_valid_o, clk_i, rst_ni)
  // The TCM answers the slot load exactly in the r2 cycle, and W is free of pipeline responses.
  `IDSCP_ASSERT(a_r2_data, r2_valid_q |-> (tcm_xrsp_valid_i && (tcm_xrsp_idx_i == r2_hidx_q)),
                clk_i, rst_ni)
  `IDSCP_ASSERT(a_r2_alone, r2_valid_q |-> !w_rsp_valid_i, clk_i, rst_ni)
  `IDSCP_ASSERT(a_next_slot_free, w_rsp_next_i |-> !m_pipe_i, clk_i, rst_ni)

endmodule
