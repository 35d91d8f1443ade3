// idscp_fv_tcm_port_mux: formal wrapper of idscp_tcm_port_mux (round-robin merge of TCM
// requester ports with the response routed back by a shift register of the granted index).
// Free inputs: reset, every requester port, the merged port's ready and response, and the watched
// requester watch_i (held for the whole trace). Assumed: the trace starts in reset; requesters
// keep the valid/ready rule (a request not taken stays valid and unchanged); the TCM side answers
// every granted request exactly TcmRspLatency cycles later and sends no other response.
//   ReadyOneHot0      at most one requester is taken per cycle
//   ReadyOnlyValid    only a valid requester is taken
//   ReadyWhenOut      a requester is taken exactly when the merged request is taken
//   OutValid          the merged request is valid exactly when some requester is valid
//   OutForward        the merged request is the request of the port holding the grant
//   OutHandshake      the merged request keeps the valid/ready rule (valid and unchanged until
//                     taken)
//   RspRoute          a response goes to exactly the requester taken TcmRspLatency cycles before,
//                     with the payload of the merged port
//   FairBound         while watch_i is valid and not taken, at most NumPorts-1 requests of other
//                     ports are taken (it is taken within NumPorts merged grants)
//   FairServed        after NumPorts-1 such grants, watch_i holds the grant
//   LockMatches, PipeMatches, FairInv, FairHoldInv   lemmas for the induction: the hold state
//                     matches a stalled merged request, the response pipeline matches the
//                     accepted requests, the count plus the distance from the arbiter pointer to
//                     watch_i stays below NumPorts, and once watch_i has waited, a held grant
//                     lies between the pointer and watch_i
`include "idscp_fv.svh"

module idscp_fv_tcm_port_mux #(
    parameter int unsigned NumPorts = 2,
    localparam int unsigned IdxW = (NumPorts > 1) ? $clog2(NumPorts) : 1
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic                [NumPorts-1:0] req_valid_i,
    input idscp_pkg::tcm_req_t [NumPorts-1:0] req_i,
    input logic                               out_req_ready_i,
    input logic                               out_rsp_valid_i,
    input idscp_pkg::tcm_rsp_t                out_rsp_i,
    input logic                [    IdxW-1:0] watch_i
);

  localparam int unsigned Lat = idscp_pkg::TcmRspLatency;
  localparam int unsigned CntWidth = $clog2(NumPorts + 1);
  localparam logic [IdxW-1:0] LastIdx = IdxW'(NumPorts - 1);

  logic                [NumPorts-1:0] req_ready;
  logic                [NumPorts-1:0] rsp_valid;
  idscp_pkg::tcm_rsp_t                rsp;
  logic                               out_req_valid;
  idscp_pkg::tcm_req_t                out_req;

  idscp_tcm_port_mux #(
      .NumPorts(NumPorts)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .req_valid_i    (req_valid_i),
      .req_ready_o    (req_ready),
      .req_i          (req_i),
      .rsp_valid_o    (rsp_valid),
      .rsp_o          (rsp),
      .out_req_valid_o(out_req_valid),
      .out_req_ready_i(out_req_ready_i),
      .out_req_o      (out_req),
      .out_rsp_valid_i(out_rsp_valid_i),
      .out_rsp_i      (out_rsp_i)
  );

  `FV_RESET_FIRST

  logic                out_taken;
  logic [NumPorts-1:0] in_taken;
  assign out_taken = out_req_valid && out_req_ready_i;
  assign in_taken  = req_valid_i & req_ready;

  // Watched requester: a valid index, held for the whole trace.
  logic [IdxW-1:0] watch_q;
  always_ff @(posedge clk_i) watch_q <= watch_i;
  `FV_ASSUME(WatchInRange, watch_i <= LastIdx)
  `FV_ASSUME(WatchStable, watch_i == watch_q)

  // Previous cycle: stalled requests (requester side and merged port).
  logic                [NumPorts-1:0] in_stall_q;
  idscp_pkg::tcm_req_t [NumPorts-1:0] in_req_q;
  logic                               out_stall_q;
  idscp_pkg::tcm_req_t                out_req_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_stall_q  <= '0;
      in_req_q    <= '0;
      out_stall_q <= 1'b0;
      out_req_q   <= '0;
    end else begin
      in_stall_q  <= req_valid_i & ~req_ready;
      in_req_q    <= req_i;
      out_stall_q <= out_req_valid && !out_req_ready_i;
      out_req_q   <= out_req;
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    `FV_ASSUME(InHandshake, !in_stall_q[p] || (req_valid_i[p] && (req_i[p] == in_req_q[p])))
  end

  // Accepted requesters of the last Lat cycles; the TCM answers each after exactly Lat cycles.
  logic [Lat-1:0][NumPorts-1:0] taken_sr_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_sr_q <= '0;
    end else begin
      taken_sr_q[0] <= in_taken;
      for (int s = 1; s < Lat; s++) taken_sr_q[s] <= taken_sr_q[s-1];
    end
  end
  `FV_ASSUME(RspContract, out_rsp_valid_i == (taken_sr_q[Lat-1] != '0))

  // Merged grants of other requesters while watch_i stays valid and not taken.
  logic [CntWidth-1:0] fair_cnt_q;
  logic                watch_valid;
  assign watch_valid = req_valid_i[watch_i];
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fair_cnt_q <= '0;
    end else if (!watch_valid || in_taken[watch_i]) begin
      fair_cnt_q <= '0;
    end else if (out_taken) begin
      fair_cnt_q <= fair_cnt_q + 1'b1;
    end
  end

  logic [IdxW:0] watch_dist;
  assign watch_dist = (watch_i >= u_dut.u_arb.ptr_q) ? (IdxW + 1)'(watch_i - u_dut.u_arb.ptr_q) :
      (IdxW + 1)'(NumPorts - 32'(u_dut.u_arb.ptr_q) + 32'(watch_i));

  // Distance from the arbiter pointer to the held grant (for the hold state).
  logic [IdxW:0] gnt_dist;
  assign gnt_dist = (u_dut.gnt_idx >= u_dut.u_arb.ptr_q) ?
      (IdxW + 1)'(u_dut.gnt_idx - u_dut.u_arb.ptr_q) :
      (IdxW + 1)'(NumPorts - 32'(u_dut.u_arb.ptr_q) + 32'(u_dut.gnt_idx));

  `FV_ASSERT(ReadyOneHot0, (req_ready & (req_ready - 1'b1)) == '0)
  `FV_ASSERT(ReadyOnlyValid, (req_ready & ~req_valid_i) == '0)
  `FV_ASSERT(ReadyWhenOut, (req_ready != '0) == out_taken)
  `FV_ASSERT(OutValid, out_req_valid == (req_valid_i != '0))
  `FV_ASSERT(OutForward,
             !out_req_valid || (u_dut.gnt[u_dut.gnt_idx] && (out_req == req_i[u_dut.gnt_idx])))
  `FV_ASSERT(OutHandshake, !out_stall_q || (out_req_valid && (out_req == out_req_q)))
  `FV_ASSERT(RspRoute,
             (rsp_valid == (out_rsp_valid_i ? taken_sr_q[Lat-1] : '0)) && (rsp == out_rsp_i))
  `FV_ASSERT(FairBound, fair_cnt_q <= CntWidth'(NumPorts - 1))
  `FV_ASSERT(FairServed,
             !(watch_valid && (fair_cnt_q == CntWidth'(NumPorts - 1))) || u_dut.gnt[watch_i])
  `FV_ASSERT(
      LockMatches,
      (u_dut.waiting_q == out_stall_q) && (!out_stall_q || (u_dut.waiting_gnt_q == u_dut.gnt)))
  for (genvar s = 0; s < Lat; s++) begin : g_pipe
    `FV_ASSERT(PipeMatches,
               (u_dut.pipe_valid_q[s] == (taken_sr_q[s] != '0)) &&
               (!u_dut.pipe_valid_q[s] ||
                (taken_sr_q[s] == (NumPorts'(1) << u_dut.pipe_idx_q[s]))))
  end
  `FV_ASSERT(
      FairInv,
      (u_dut.u_arb.ptr_q <= LastIdx) && ((32'(fair_cnt_q) + 32'(watch_dist)) <= NumPorts - 1))
  `FV_ASSERT(FairHoldInv, !(out_stall_q && (fair_cnt_q != '0)) || (gnt_dist <= watch_dist))

endmodule
