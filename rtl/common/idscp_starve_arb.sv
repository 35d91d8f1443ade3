// idscp_starve_arb: fixed-priority arbiter (requester 0 highest) with anti-starvation counters.
// Function: every requester 1..N-1 has a wait counter that counts cycles in which it requests and
// its grant is not consumed; it saturates at limit_i and clears when the requester is granted
// with advance_i high or stops requesting. A requester whose count has reached limit_i is starved
// and wins over every other requester (the lowest-index starved requester first); without a
// starved requester the lowest-index requester wins. With the grant consumed every cycle, a
// requester 1..N-1 is granted at the latest L + N - 1 cycles after it starts requesting when the
// limit L >= N - 2, and requester 0 within the same bound when L >= N - 1 (with L = N - 2 the
// starved requesters can take every grant in turn). A smaller limit lets low-index starved
// requesters win repeatedly; a limit of zero makes every waiting requester 1..N-1 starved at
// once (they then always rank above 0).
// Latency: grant is combinational from req_i and the counters; counters update on the edge.
`include "idscp_assert.svh"

module idscp_starve_arb #(
    parameter int unsigned N    = 2,
    parameter int unsigned CntW = 4,
    localparam int unsigned IdxWidth = (N > 1) ? $clog2(N) : 1
) (
    // Clock and reset
    input  logic                clk_i,
    input  logic                rst_ni,
    // Requests, starvation limit in cycles, grant consumed this cycle
    input  logic [       N-1:0] req_i,
    input  logic [    CntW-1:0] limit_i,
    input  logic                advance_i,
    // Grant
    output logic [       N-1:0] gnt_o,
    output logic [IdxWidth-1:0] gnt_idx_o
);

  `IDSCP_STATIC_ASSERT(g_n_check, N >= 2, "idscp_starve_arb: N must be at least 2")
  `IDSCP_STATIC_ASSERT(g_cnt_check, CntW >= 1, "idscp_starve_arb: CntW must be at least 1")

  logic [CntW-1:0] wait_cnt_q [N];
  logic [CntW-1:0] wait_cnt_d [N];
  logic [N-1:0]    starved;
  logic [N-1:0]    cand;

  // Requester 0 has the highest fixed priority and never counts.
  always_comb begin
    starved = '0;
    for (int unsigned i = 1; i < N; i++) begin
      starved[i] = req_i[i] && (wait_cnt_q[i] >= limit_i);
    end
  end

  // Candidates: the starved requesters when there are any, else all requesters.
  assign cand = (starved != '0) ? starved : req_i;

  always_comb begin
    gnt_o     = '0;
    gnt_idx_o = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (cand[i] && (gnt_o == '0)) begin
        gnt_o[i]  = 1'b1;
        gnt_idx_o = IdxWidth'(i);
      end
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      wait_cnt_d[i] = '0;
      if ((i != 0) && req_i[i] && !(gnt_o[i] && advance_i)) begin
        wait_cnt_d[i] = (wait_cnt_q[i] >= limit_i) ? limit_i : wait_cnt_q[i] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < N; i++) begin
        wait_cnt_q[i] <= '0;
      end
    end else begin
      for (int unsigned i = 0; i < N; i++) begin
        wait_cnt_q[i] <= wait_cnt_d[i];
      end
    end
  end

  `IDSCP_ASSERT_ONEHOT0(GntOneHot0, gnt_o, clk_i, rst_ni)
  `IDSCP_ASSERT(GntOnlyRequested, (gnt_o & ~req_i) == '0, clk_i, rst_ni)
  `IDSCP_ASSERT(GntWhenRequested, (req_i != '0) |-> (gnt_o != '0), clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(GntKnown, {gnt_o, gnt_idx_o}, clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(LimitKnown, limit_i, clk_i, rst_ni)

  // Counters stay within the limit while the limit is held.
  for (genvar i = 0; i < N; i++) begin : g_cnt_bound
    `IDSCP_ASSERT(CntBounded, $stable(limit_i) |-> (wait_cnt_q[i] <= limit_i), clk_i, rst_ni)
  end

endmodule
