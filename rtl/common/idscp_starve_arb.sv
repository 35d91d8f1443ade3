// idscp_starve_arb: fixed-priority arbiter (requester 0 highest) with anti-starvation counters.
// Counters: a requester of CntMask (never requester 0) counts the cycles in which it requests and
// is not granted with advance_i, saturating at 2^CntW - 1; the count clears when it is granted
// with advance_i or does not request. Its starved flag is a flop, set for the next cycle when the
// updated count reaches limit_i. Grant: none while block_i (counters keep counting); else, with a
// starved flag set, only the lowest-index starved requester, when it requests (nobody when it has
// withdrawn its request); else the lowest-index requester. So gnt_o[0] = req_i[0] && !block_i &&
// no flag set: flops and its own request, no path from the other requests.
// Bound (advance_i with every grant, limit L held, L' = max(L, 1)): a counted requester with m
// counted requesters below it waits at most L' + m + b cycles, b the blocked cycles after its
// flag is set, if L' >= m + b; requester 0 waits at most K + b (K counted requesters, b its
// blocked cycles) if L' >= K + b. Both are tight. Proof: in any L' + 1 consecutive cycles a
// counted requester is the starved candidate at most once (its flag needs L' waiting cycles
// after a grant or withdrawal). Uncounted requesters 1..N-1 have no bound.
// Latency: grant combinational from req_i, block_i and flops; counters and flags update on the
// edge; a change of limit_i acts on the flags of the next cycle.
`include "idscp_assert.svh"

module idscp_starve_arb #(
    parameter int unsigned N = 2,
    parameter int unsigned CntW = 4,
    parameter logic [N-1:0] CntMask = ~N'(1),
    localparam int unsigned IdxWidth = (N > 1) ? $clog2(N) : 1
) (
    // Clock and reset
    input  logic                clk_i,
    input  logic                rst_ni,
    // Requests; block_i: no grant this cycle; advance_i: the grant is consumed this cycle
    input  logic [       N-1:0] req_i,
    input  logic                block_i,
    input  logic                advance_i,
    // Starvation limit in waiting cycles
    input  logic [    CntW-1:0] limit_i,
    // Grant (one-hot0) and its index (zero without a grant)
    output logic [       N-1:0] gnt_o,
    output logic [IdxWidth-1:0] gnt_idx_o
);

  `IDSCP_STATIC_ASSERT(g_n_check, N >= 2, "idscp_starve_arb: N must be at least 2")
  `IDSCP_STATIC_ASSERT(g_cnt_check, CntW >= 1, "idscp_starve_arb: CntW must be at least 1")
  `IDSCP_STATIC_ASSERT(g_mask_check, !CntMask[0], "idscp_starve_arb: requester 0 has no counter")

  localparam logic [CntW-1:0] CntMax = '1;

  logic [N-1:0][CntW-1:0] cnt_q;
  logic [N-1:0][CntW-1:0] cnt_d;
  logic [N-1:0][CntW-1:0] cnt_inc;
  logic [N-1:0]           inc_reached;
  logic [N-1:0]           waiting;
  logic [N-1:0]           starved_q;
  logic [N-1:0]           starved_d;
  logic [N-1:0]           starved_first;
  logic                   starved_any;

  // ---------------------------------------------------------------------------------------------
  // Grant: while a flag is set the candidate comes from the flags (flops) alone; requester 0's
  // grant sees no other request, requester i > 0 sees the requests below it only without a flag.
  // ---------------------------------------------------------------------------------------------
  assign starved_any = |starved_q;

  // Lowest-index starved flag, one-hot.
  always_comb begin : p_starved_first
    starved_first = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (starved_q[i] && (starved_first == '0)) begin
        starved_first[i] = 1'b1;
      end
    end
  end

  // Requester 0: its own request and flops only.
  assign gnt_o[0] = req_i[0] && !block_i && !starved_any;

  for (genvar i = 1; i < N; i++) begin : g_gnt
    logic req_below;
    assign req_below = |req_i[i-1:0];
    assign gnt_o[i]  = req_i[i] && !block_i && (starved_any ? starved_first[i] : !req_below);
  end

  always_comb begin : p_gnt_idx
    gnt_idx_o = '0;
    for (int unsigned i = 1; i < N; i++) begin
      if (gnt_o[i]) begin
        gnt_idx_o = gnt_idx_o | IdxWidth'(i);
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Wait counters and starved flags. The saturating increment and its compare with limit_i come
  // from flops and limit_i; the grant only selects between them and zero.
  // ---------------------------------------------------------------------------------------------
  always_comb begin : p_cnt_inc
    for (int unsigned i = 0; i < N; i++) begin
      cnt_inc[i]     = (cnt_q[i] == CntMax) ? CntMax : cnt_q[i] + 1'b1;
      inc_reached[i] = (cnt_inc[i] >= limit_i);
    end
  end

  assign waiting = CntMask & req_i & ~(gnt_o &{N{advance_i}});

  always_comb begin : p_cnt_d
    for (int unsigned i = 0; i < N; i++) begin
      cnt_d[i]     = waiting[i] ? cnt_inc[i] : '0;
      starved_d[i] = waiting[i] && inc_reached[i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_cnt_q
    if (!rst_ni) begin
      cnt_q     <= '0;
      starved_q <= '0;
    end else begin
      cnt_q     <= cnt_d;
      starved_q <= starved_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  `IDSCP_ASSERT_ONEHOT0(GntOneHot0, gnt_o, clk_i, rst_ni)
  `IDSCP_ASSERT(GntOnlyRequested, (gnt_o & ~req_i) == '0, clk_i, rst_ni)
  `IDSCP_ASSERT_IMPLY(GntNoneBlocked, block_i, gnt_o == '0, clk_i, rst_ni)
  `IDSCP_ASSERT_IMPLY(GntWorkConserving, !block_i && !starved_any && (req_i != '0), gnt_o != '0,
                      clk_i, rst_ni)
  `IDSCP_ASSERT_IMPLY(GntStarvedOnly, starved_any, (gnt_o & ~starved_first) == '0, clk_i, rst_ni)
  `IDSCP_ASSERT(Gnt0Independent, gnt_o[0] == (req_i[0] && !block_i && !starved_any), clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(GntKnown, {gnt_o, gnt_idx_o}, clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(LimitKnown, limit_i, clk_i, rst_ni)
  `IDSCP_COVER(CoverStarvedGrant, starved_any && (gnt_o != '0), clk_i, rst_ni)

  // Counters: the next count is zero or one step up, saturating (never wrapping); a set flag
  // follows a waiting cycle; requesters outside CntMask never count.
  for (genvar i = 0; i < N; i++) begin : g_cnt_assert
    logic cnt_step;
    assign cnt_step = (cnt_d[i] == cnt_q[i] + 1'b1) ||
        ((cnt_d[i] == CntMax) && (cnt_q[i] == CntMax));
    `IDSCP_ASSERT(CntBounded, (cnt_d[i] == '0) || cnt_step, clk_i, rst_ni)
    `IDSCP_ASSERT_IMPLY(StarvedCounted, starved_q[i], cnt_q[i] != '0, clk_i, rst_ni)
    if (!CntMask[i]) begin : g_uncounted
      `IDSCP_ASSERT(CntUncounted, (cnt_q[i] == '0) && !starved_q[i], clk_i, rst_ni)
    end
  end

endmodule
