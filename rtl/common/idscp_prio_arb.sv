// idscp_prio_arb: fixed-priority arbiter, requester 0 highest.
// Function: gnt_o has the lowest-index set bit of req_i (one-hot, or zero when no request);
// gnt_idx_o is its index (zero when no request).
// Latency: purely combinational, no state.
`include "idscp_assert.svh"

module idscp_prio_arb #(
    parameter int unsigned N = 2,
    localparam int unsigned IdxWidth = (N > 1) ? $clog2(N) : 1
) (
    // Requests and grant
    input  logic [       N-1:0] req_i,
    output logic [       N-1:0] gnt_o,
    output logic [IdxWidth-1:0] gnt_idx_o
);

  `IDSCP_STATIC_ASSERT(g_n_check, N >= 1, "idscp_prio_arb: N must be at least 1")

  // Priority chain: a requester wins when no lower index requests.
  always_comb begin
    gnt_o     = '0;
    gnt_idx_o = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (req_i[i] && (gnt_o == '0)) begin
        gnt_o[i]  = 1'b1;
        gnt_idx_o = IdxWidth'(i);
      end
    end
  end

  `IDSCP_ASSERT_FINAL(GntOneHot0, $onehot0(gnt_o), "more than one grant")
  `IDSCP_ASSERT_FINAL(GntOnlyRequested, (gnt_o & ~req_i) == '0, "grant without a request")
  `IDSCP_ASSERT_FINAL(GntWhenRequested, (req_i == '0) || (gnt_o == (req_i & ~(req_i - 1'b1))),
                      "the grant is not the lowest-index request")

endmodule
