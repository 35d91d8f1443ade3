// idscp_rr_arb: round-robin arbiter with a registered priority pointer.
// Function: the grant goes to the first requester at or after the pointer, wrapping around;
// gnt_o is one-hot (zero without a request) and gnt_idx_o its index. When advance_i is high in a
// cycle with a grant (the grant was consumed), the pointer moves to the requester after the
// granted one, so every requester that keeps requesting is granted within N grants.
// Latency: grant is combinational from req_i and the pointer; the pointer updates on the edge.
`include "idscp_assert.svh"

module idscp_rr_arb #(
    parameter int unsigned N = 2,
    localparam int unsigned IdxWidth = (N > 1) ? $clog2(N) : 1
) (
    // Clock and reset
    input  logic                clk_i,
    input  logic                rst_ni,
    // Requests; advance_i: the current grant is consumed this cycle
    input  logic [       N-1:0] req_i,
    input  logic                advance_i,
    // Grant
    output logic [       N-1:0] gnt_o,
    output logic [IdxWidth-1:0] gnt_idx_o
);

  `IDSCP_STATIC_ASSERT(g_n_check, N >= 1, "idscp_rr_arb: N must be at least 1")

  localparam logic [IdxWidth-1:0] LastIdx = IdxWidth'(N - 1);

  logic [IdxWidth-1:0] ptr_q;
  logic [IdxWidth-1:0] ptr_d;
  logic [       N-1:0] at_or_after_ptr;
  logic [       N-1:0] req_upper;

  // Requesters at or above the pointer take precedence over those below it.
  always_comb begin
    at_or_after_ptr = '0;
    for (int unsigned i = 0; i < N; i++) begin
      at_or_after_ptr[i] = (IdxWidth'(i) >= ptr_q);
    end
  end

  assign req_upper = req_i & at_or_after_ptr;

  // Two fixed-priority chains: the upper group first, then all requesters.
  always_comb begin
    gnt_o     = '0;
    gnt_idx_o = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (req_upper[i] && (gnt_o == '0)) begin
        gnt_o[i]  = 1'b1;
        gnt_idx_o = IdxWidth'(i);
      end
    end
    for (int unsigned i = 0; i < N; i++) begin
      if (req_i[i] && (gnt_o == '0)) begin
        gnt_o[i]  = 1'b1;
        gnt_idx_o = IdxWidth'(i);
      end
    end
  end

  always_comb begin
    ptr_d = ptr_q;
    if (advance_i && (req_i != '0)) begin
      ptr_d = (gnt_idx_o == LastIdx) ? '0 : gnt_idx_o + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptr_q <= '0;
    end else begin
      ptr_q <= ptr_d;
    end
  end

  `IDSCP_ASSERT_ONEHOT0(GntOneHot0, gnt_o, clk_i, rst_ni)
  `IDSCP_ASSERT(GntOnlyRequested, (gnt_o & ~req_i) == '0, clk_i, rst_ni)
  `IDSCP_ASSERT(GntWhenRequested, (req_i != '0) |-> (gnt_o != '0), clk_i, rst_ni)
  if ((2 ** IdxWidth) != N) begin : g_ptr_check
    `IDSCP_ASSERT(PtrInRange, ptr_q <= LastIdx, clk_i, rst_ni)
  end
  `IDSCP_ASSERT_KNOWN(GntKnown, {gnt_o, gnt_idx_o}, clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(AdvanceKnown, advance_i, clk_i, rst_ni)

endmodule
