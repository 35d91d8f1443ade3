// idscp_fv_starve_arb: formal wrapper of idscp_starve_arb (fixed priority with anti-starvation
// counters). Free inputs: reset, requests, limit, advance, the watched requester watch_i and the
// mode bound_i (both held for the whole trace). Reference counters follow the documented rule:
// a requester 1..N-1 counts the cycles in which it requests and its grant is not consumed,
// saturating at limit_i; the count clears when its grant is consumed or it stops requesting.
// Every property except the starvation bound holds for any stimulus. In the bound mode
// (bound_i high) the documented conditions are assumed: the grant is consumed in every cycle,
// limit_i is held and limit_i >= N - 2 for a watched requester 1..N-1. The documented bound
// does not cover requester 0: with limit_i = N - 2 the requesters 1..N-1 can take every grant
// (for N = 3 and a limit of 1, requesters 1 and 2 alternate for ever), so for watch_i = 0 the
// bound mode assumes limit_i >= N - 1, under which requester 0 meets the same bound.
//   GntOneHot0, GntOnlyRequested, GntWhenRequested, IdxMatchesGnt   grant shape
//   GntExpected    lowest-index starved requester when there is one, else lowest request
//   CntMatchesRef  each wait counter of the block equals the reference counter
//   CntBounded     while limit_i is held, every counter is at most limit_i
//   StarveBound    (bound mode) watch_i waits at most limit_i + N - 2 cycles, so it is granted
//                  at the latest in the (limit_i + N - 1)-th cycle of its request
//   StarveServed   (bound mode) after limit_i + N - 2 waiting cycles watch_i holds the grant
`include "idscp_fv.svh"

module idscp_fv_starve_arb #(
    parameter int unsigned N    = 2,
    parameter int unsigned CntW = 4,
    localparam int unsigned IdxWidth = (N > 1) ? $clog2(N) : 1
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic [       N-1:0] req_i,
    input logic [    CntW-1:0] limit_i,
    input logic                advance_i,
    input logic [IdxWidth-1:0] watch_i,
    input logic                bound_i
);

  localparam logic [IdxWidth-1:0] LastIdx = IdxWidth'(N - 1);
  // Width of the waiting-cycle count: up to the largest limit plus N, saturating.
  localparam int unsigned WaitW = CntW + $clog2(N) + 1;
  localparam logic [WaitW-1:0] WaitMax = '1;

  logic [       N-1:0] gnt;
  logic [IdxWidth-1:0] gnt_idx;

  idscp_starve_arb #(
      .N   (N),
      .CntW(CntW)
  ) u_dut (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req_i),
      .limit_i  (limit_i),
      .advance_i(advance_i),
      .gnt_o    (gnt),
      .gnt_idx_o(gnt_idx)
  );

  `FV_RESET_FIRST

  // Previous values of the held inputs.
  logic [IdxWidth-1:0] watch_q;
  logic                bound_q;
  logic [    CntW-1:0] limit_q;
  always_ff @(posedge clk_i) begin
    watch_q <= watch_i;
    bound_q <= bound_i;
    limit_q <= limit_i;
  end
  `FV_ASSUME(WatchStable, (watch_i == watch_q) && (bound_i == bound_q))
  `FV_ASSUME(WatchInRange, watch_i <= LastIdx)
  `FV_ASSUME(BoundAdvance, !bound_i || advance_i)
  `FV_ASSUME(BoundLimitHeld, !bound_i || (limit_i == limit_q))
  // Requesters 1..N-1: the documented limit L >= N - 2; requester 0: L >= N - 1.
  `FV_ASSUME(BoundLimitMin, !bound_i || (32'(limit_i) + 2 >= N + ((watch_i == '0) ? 1 : 0)))

  // Reference counters and grant.
  logic [CntW-1:0] ref_cnt_q[N];
  logic [   N-1:0] ref_starved;
  logic [   N-1:0] ref_cand;
  logic [   N-1:0] exp_gnt;

  always_comb begin
    ref_starved = '0;
    for (int unsigned i = 1; i < N; i++) begin
      ref_starved[i] = req_i[i] && (ref_cnt_q[i] >= limit_i);
    end
    ref_cand = (ref_starved != '0) ? ref_starved : req_i;
    exp_gnt  = ref_cand & ~(ref_cand - 1'b1);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < N; i++) ref_cnt_q[i] <= '0;
    end else begin
      for (int unsigned i = 0; i < N; i++) begin
        if ((i == 0) || !req_i[i] || (exp_gnt[i] && advance_i)) begin
          ref_cnt_q[i] <= '0;
        end else if (ref_cnt_q[i] >= limit_i) begin
          ref_cnt_q[i] <= limit_i;
        end else begin
          ref_cnt_q[i] <= ref_cnt_q[i] + 1'b1;
        end
      end
    end
  end

  // Cycles in which watch_i has requested without a consumed grant since its request started.
  logic [WaitW-1:0] wait_q;
  logic             watch_req;
  assign watch_req = req_i[watch_i];
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (!watch_req || (gnt[watch_i] && advance_i)) begin
      wait_q <= '0;
    end else if (wait_q != WaitMax) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  logic [WaitW-1:0] wait_limit;
  assign wait_limit = WaitW'(limit_i) + WaitW'(N - 2);

  logic [N-1:0] idx_onehot;
  assign idx_onehot = N'(1) << gnt_idx;

  `FV_ASSERT(GntOneHot0, (gnt & (gnt - 1'b1)) == '0)
  `FV_ASSERT(GntOnlyRequested, (gnt & ~req_i) == '0)
  `FV_ASSERT(GntWhenRequested, (req_i == '0) || (gnt != '0))
  `FV_ASSERT(IdxMatchesGnt, (gnt == '0) ? (gnt_idx == '0) : (idx_onehot == gnt))
  `FV_ASSERT(GntExpected, gnt == exp_gnt)
  for (genvar i = 0; i < N; i++) begin : g_cnt
    `FV_ASSERT(CntMatchesRef, u_dut.wait_cnt_q[i] == ref_cnt_q[i])
    `FV_ASSERT(CntBounded, (limit_i != limit_q) || (ref_cnt_q[i] <= limit_i))
  end
  `FV_ASSERT(StarveBound, !bound_i || (wait_q <= wait_limit))
  `FV_ASSERT(StarveServed, !(bound_i && watch_req && (wait_q == wait_limit)) || gnt[watch_i])

`ifndef FORMAL
  // CntBounded once more in temporal form (simulation only).
  for (genvar i = 0; i < N; i++) begin : g_cnt_sva
    `IDSCP_ASSERT(CntBoundedSva, $stable(limit_i) |-> (ref_cnt_q[i] <= limit_i), clk_i, rst_ni)
  end
`endif

endmodule
