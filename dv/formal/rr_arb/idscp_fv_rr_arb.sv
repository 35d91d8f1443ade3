// idscp_fv_rr_arb: formal wrapper of idscp_rr_arb (round robin with a registered pointer).
// Free inputs: reset, requests, advance and the watched requester watch_i (any requester, held
// for the whole trace). Assumed: the trace starts in reset; watch_i is a requester index and
// stable. A reference pointer follows the documented rule (after a consumed grant it moves to
// the requester after the granted one).
//   GntOneHot0, GntOnlyRequested, GntWhenRequested, IdxMatchesGnt   grant shape
//   GntFirstFromPtr   the grant is the first request at or after the reference pointer
//   PtrMatchesRef     the block's pointer equals the reference pointer and stays below N
//   FairBound         while watch_i requests without a consumed grant of its own, at most N-1
//                     grants of other requesters are consumed (it is served within N grants)
//   FairServed        after N-1 such grants, a still requesting watch_i holds the grant
//   FairInv           (lemma for the induction) the count plus the distance from the pointer
//                     to watch_i stays below N
`include "idscp_fv.svh"

module idscp_fv_rr_arb #(
    parameter int unsigned N = 2,
    localparam int unsigned IdxWidth = (N > 1) ? $clog2(N) : 1
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic [       N-1:0] req_i,
    input logic                advance_i,
    input logic [IdxWidth-1:0] watch_i
);

  localparam int unsigned CntWidth = $clog2(N + 1);
  localparam logic [IdxWidth-1:0] LastIdx = IdxWidth'(N - 1);

  logic [       N-1:0] gnt;
  logic [IdxWidth-1:0] gnt_idx;

  idscp_rr_arb #(
      .N(N)
  ) u_dut (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req_i),
      .advance_i(advance_i),
      .gnt_o    (gnt),
      .gnt_idx_o(gnt_idx)
  );

  `FV_RESET_FIRST

  // Watched requester: a valid index, held for the whole trace.
  logic [IdxWidth-1:0] watch_q;
  always_ff @(posedge clk_i) watch_q <= watch_i;
  `FV_ASSUME(WatchInRange, watch_i <= LastIdx)
  `FV_ASSUME(WatchStable, watch_i == watch_q)

  // Reference pointer.
  logic [IdxWidth-1:0] ref_ptr_q;
  logic                consumed;
  assign consumed = advance_i && (req_i != '0);
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_ptr_q <= '0;
    end else if (consumed) begin
      ref_ptr_q <= (gnt_idx == LastIdx) ? '0 : gnt_idx + 1'b1;
    end
  end

  // Expected grant: first request at or after the reference pointer, wrapping around.
  logic [N-1:0] exp_gnt;
  always_comb begin
    exp_gnt = '0;
    for (int unsigned k = 0; k < N; k++) begin
      int unsigned i;
      i = (32'(ref_ptr_q) + k) % N;
      if (req_i[i] && (exp_gnt == '0)) exp_gnt[i] = 1'b1;
    end
  end

  // Consumed grants of other requesters while watch_i keeps requesting unserved.
  logic [CntWidth-1:0] fair_cnt_q;
  logic                watch_req;
  assign watch_req = req_i[watch_i];
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fair_cnt_q <= '0;
    end else if (!watch_req || (advance_i && gnt[watch_i])) begin
      fair_cnt_q <= '0;
    end else if (consumed) begin
      fair_cnt_q <= fair_cnt_q + 1'b1;
    end
  end

  // Distance from the pointer to watch_i, counted in requesters.
  logic [IdxWidth:0] watch_dist;
  assign watch_dist = (watch_i >= ref_ptr_q) ? (IdxWidth + 1)'(watch_i - ref_ptr_q) :
      (IdxWidth + 1)'(N - 32'(ref_ptr_q) + 32'(watch_i));

  logic [N-1:0] idx_onehot;
  assign idx_onehot = N'(1) << gnt_idx;

  `FV_ASSERT(GntOneHot0, (gnt & (gnt - 1'b1)) == '0)
  `FV_ASSERT(GntOnlyRequested, (gnt & ~req_i) == '0)
  `FV_ASSERT(GntWhenRequested, (req_i == '0) || (gnt != '0))
  `FV_ASSERT(IdxMatchesGnt, (gnt == '0) ? (gnt_idx == '0) : (idx_onehot == gnt))
  `FV_ASSERT(GntFirstFromPtr, gnt == exp_gnt)
  `FV_ASSERT(PtrMatchesRef, (u_dut.ptr_q == ref_ptr_q) && (ref_ptr_q <= LastIdx))
  `FV_ASSERT(FairBound, fair_cnt_q <= CntWidth'(N - 1))
  `FV_ASSERT(FairServed, !(watch_req && (fair_cnt_q == CntWidth'(N - 1))) || gnt[watch_i])
  `FV_ASSERT(FairInv, (32'(fair_cnt_q) + 32'(watch_dist)) <= N - 1)

`ifndef FORMAL
  // The pointer rule once more in temporal form (simulation only).
  `IDSCP_ASSERT(PtrAdvanceSva, consumed |=> (u_dut.ptr_q == (($past(gnt_idx)
                               == LastIdx) ? '0 : $past(gnt_idx) + 1'b1)), clk_i, rst_ni)
  `IDSCP_ASSERT(PtrHoldSva, !consumed |=> $stable(u_dut.ptr_q), clk_i, rst_ni)
`endif

endmodule
