// idscp_fv_starve_arb: formal wrapper of idscp_starve_arb (fixed priority with anti-starvation
// counters and registered starved flags). Free inputs: reset, requests, block, advance, limit, the
// watched requester watch_i and the mode bound_i (both held for the whole trace). The reference
// follows the rule of the block header: a requester of CntMask counts the cycles in which it
// requests and is not granted with advance (saturating at 2^CntW - 1), clearing when granted with
// advance or idle; its flag is set for the next cycle when the updated count reaches the limit.
// Grant: none while blocked; else the lowest flagged requester if it requests (nobody if not);
// without a flag the lowest request. Every property except the bound holds for any stimulus.
// Bound mode (bound_i): advance_i high, limit_i held, watch_i counted or 0, L' = max(limit, 1) at
// least m (counted requesters below watch_i; for watch_i = 0, K = all counted requesters), and a
// blocked cycle counted in b only while b < L' - m. b counts the blocked cycles in which watch_i
// requests with its flag set (watch_i = 0: in which it requests).
//   GntOneHot0, GntOnlyRequested, IdxMatchesGnt, GntNoneBlocked   grant shape
//   GntWorkConserving  without a flag and unblocked, some request is granted
//   GntExpected        the reference grant; Gnt0Independent: gnt[0] = req[0], !block, no flag
//   CntMatchesRef, FlagMatchesRef, CntBounded   counters and flags; a count clears or steps by one
//   StarveBound        (bound mode) watch_i waits at most L' + m + b cycles (0: K + b)
//   StarveServed       (bound mode) an unblocked watch_i that has waited that long holds the grant
//   WaitCnt, WaitFlag, BlkBounded (lemmas)  the watched counter and flag follow its waiting cycles
`include "idscp_fv.svh"

module idscp_fv_starve_arb #(
    parameter int unsigned N = 2,
    parameter int unsigned CntW = 4,
    parameter logic [N-1:0] CntMask = ~N'(1),
    localparam int unsigned IdxWidth = (N > 1) ? $clog2(N) : 1
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic [       N-1:0] req_i,
    input logic                block_i,
    input logic                advance_i,
    input logic [    CntW-1:0] limit_i,
    input logic [IdxWidth-1:0] watch_i,
    input logic                bound_i
);

  localparam logic [IdxWidth-1:0] LastIdx = IdxWidth'(N - 1);
  localparam logic [CntW-1:0] CntMax = '1;
  // Width of the waiting-cycle count: twice the largest limit plus N, saturating.
  localparam int unsigned WaitW = CntW + $clog2(N) + 2;
  localparam logic [WaitW-1:0] WaitMax = '1;

  logic [       N-1:0] gnt;
  logic [IdxWidth-1:0] gnt_idx;

  idscp_starve_arb #(
      .N      (N),
      .CntW   (CntW),
      .CntMask(CntMask)
  ) u_dut (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req_i),
      .block_i  (block_i),
      .advance_i(advance_i),
      .limit_i  (limit_i),
      .gnt_o    (gnt),
      .gnt_idx_o(gnt_idx)
  );

  `FV_RESET_FIRST

  // Counted requesters below each index, and in all.
  function automatic logic [WaitW-1:0] count_below(input int unsigned idx);
    logic [WaitW-1:0] n;
    n = '0;
    for (int unsigned j = 0; j < N; j++) begin
      if ((j < idx) && CntMask[j]) n = n + 1'b1;
    end
    return n;
  endfunction

  // Previous values of the held inputs.
  logic [IdxWidth-1:0] watch_q;
  logic                bound_q;
  logic [    CntW-1:0] limit_q;
  always_ff @(posedge clk_i) begin
    watch_q <= watch_i;
    bound_q <= bound_i;
    limit_q <= limit_i;
  end

  logic             watch_req;
  logic             watch_counted;
  logic [WaitW-1:0] lim_eff;
  logic [WaitW-1:0] need;
  logic [WaitW-1:0] budget;
  assign watch_req     = req_i[watch_i];
  assign watch_counted = CntMask[watch_i];
  assign lim_eff       = (limit_i == '0) ? WaitW'(1) : WaitW'(limit_i);
  assign need          = (watch_i == '0) ? count_below(N) : count_below(32'(watch_i));
  assign budget        = lim_eff - need;

  `FV_ASSUME(WatchStable, (watch_i == watch_q) && (bound_i == bound_q))
  `FV_ASSUME(WatchInRange, watch_i <= LastIdx)
  `FV_ASSUME(BoundAdvance, !bound_i || advance_i)
  `FV_ASSUME(BoundLimitHeld, !bound_i || (limit_i == limit_q))
  `FV_ASSUME(BoundWatched, !bound_i || watch_counted || (watch_i == '0))
  `FV_ASSUME(BoundLimitMin, !bound_i || (lim_eff >= need))

  // Reference counters, flags and grant.
  logic [N-1:0][CntW-1:0] ref_cnt_q;
  logic [N-1:0]           ref_flag_q;
  logic [N-1:0]           ref_first;
  logic [N-1:0]           ref_low;
  logic [N-1:0]           exp_gnt;

  always_comb begin
    ref_first = ref_flag_q & ~(ref_flag_q - 1'b1);
    ref_low   = req_i & ~(req_i - 1'b1);
    if (block_i) begin
      exp_gnt = '0;
    end else if (ref_flag_q != '0) begin
      exp_gnt = ref_first & req_i;
    end else begin
      exp_gnt = ref_low;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_cnt_q  <= '0;
      ref_flag_q <= '0;
    end else begin
      for (int unsigned i = 0; i < N; i++) begin
        logic [CntW-1:0] inc;
        inc = (ref_cnt_q[i] == CntMax) ? CntMax : ref_cnt_q[i] + 1'b1;
        if (!CntMask[i] || !req_i[i] || (exp_gnt[i] && advance_i)) begin
          ref_cnt_q[i]  <= '0;
          ref_flag_q[i] <= 1'b0;
        end else begin
          ref_cnt_q[i]  <= inc;
          ref_flag_q[i] <= (inc >= limit_i);
        end
      end
    end
  end

  // Waiting cycles of watch_i in its current request, and the blocked cycles counted in b.
  logic [WaitW-1:0] wait_q;
  logic [WaitW-1:0] blk_q;
  logic             in_phase;
  assign in_phase = watch_req && ((watch_i == '0) || ref_flag_q[watch_i]);
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
      blk_q  <= '0;
    end else if (!watch_req || (gnt[watch_i] && advance_i)) begin
      wait_q <= '0;
      blk_q  <= '0;
    end else begin
      if (wait_q != WaitMax) wait_q <= wait_q + 1'b1;
      if (in_phase && block_i && (blk_q != WaitMax)) blk_q <= blk_q + 1'b1;
    end
  end

  `FV_ASSUME(BoundBlock, !(bound_i && in_phase && block_i) || (blk_q < budget))

  logic [WaitW-1:0] wait_limit;
  assign wait_limit = ((watch_i == '0) ? need : lim_eff + need) + blk_q;

  // Previous counter values of the block.
  logic [N-1:0][CntW-1:0] cnt_prev_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cnt_prev_q <= '0;
    else cnt_prev_q <= u_dut.cnt_q;
  end

  logic [N-1:0] idx_onehot;
  assign idx_onehot = N'(1) << gnt_idx;

  `FV_ASSERT(GntOneHot0, (gnt & (gnt - 1'b1)) == '0)
  `FV_ASSERT(GntOnlyRequested, (gnt & ~req_i) == '0)
  `FV_ASSERT(IdxMatchesGnt, (gnt == '0) ? (gnt_idx == '0) : (idx_onehot == gnt))
  `FV_ASSERT(GntNoneBlocked, !block_i || (gnt == '0))
  `FV_ASSERT(GntWorkConserving, block_i || (ref_flag_q != '0) || (req_i == '0) || (gnt != '0))
  `FV_ASSERT(GntExpected, gnt == exp_gnt)
  `FV_ASSERT(Gnt0Independent, gnt[0] == (req_i[0] && !block_i && (ref_flag_q == '0)))
  `FV_ASSERT(FlagMatchesRef, u_dut.starved_q == ref_flag_q)
  for (genvar i = 0; i < N; i++) begin : g_cnt
    logic [CntW-1:0] cnt;
    assign cnt = u_dut.cnt_q[i];
    `FV_ASSERT(CntMatchesRef, cnt == ref_cnt_q[i])
    `FV_ASSERT(CntBounded,
               (cnt == '0) || (cnt == cnt_prev_q[i] + 1'b1) ||
               ((cnt == CntMax) && (cnt_prev_q[i] == CntMax)))
  end
  `FV_ASSERT(StarveBound, !bound_i || (wait_q <= wait_limit))
  `FV_ASSERT(StarveServed,
             !(bound_i && watch_req && !block_i && (wait_q == wait_limit)) || gnt[watch_i])

  // Lemmas: the watched counter is its saturated waiting count; in the bound mode its flag is set
  // exactly when it has waited L' cycles, and b stays within the budget.
  logic [CntW-1:0] watch_cnt_exp;
  assign watch_cnt_exp = (wait_q >= WaitW'(CntMax)) ? CntMax : wait_q[CntW-1:0];
  `FV_ASSERT(WaitCnt, !watch_counted || (u_dut.cnt_q[watch_i] == watch_cnt_exp))
  `FV_ASSERT(WaitFlag, !bound_i || !watch_counted || (ref_flag_q[watch_i] == (wait_q >= lim_eff)))
  `FV_ASSERT(BlkBounded, (blk_q <= wait_q) && (!bound_i || (blk_q <= budget)))

`ifndef FORMAL
  // CntBounded and StarveBound once more in temporal form (simulation only).
  // One property per counter value v: the next count is 0 or v + 1 (v at the maximum).
  for (genvar i = 0; i < N; i++) begin : g_cnt_sva
    for (genvar v = 0; v <= int'(CntMax); v++) begin : g_val
      localparam logic [CntW-1:0] Val = CntW'(v);
      localparam logic [CntW-1:0] Next = (Val == CntMax) ? CntMax : CntW'(v + 1);
      `IDSCP_ASSERT(CntBoundedSva, (u_dut.cnt_q[i] == Val) |=> (u_dut.cnt_q[i] inside {'0, Next}),
                    clk_i, rst_ni)
    end
  end
  `IDSCP_ASSERT(StarveBoundSva, (bound_i && watch_req && !gnt[watch_i]) |=> (wait_q <= wait_limit),
                clk_i, rst_ni)
`endif

endmodule
