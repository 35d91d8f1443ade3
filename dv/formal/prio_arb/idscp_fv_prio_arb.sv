// idscp_fv_prio_arb: formal wrapper of idscp_prio_arb (fixed priority, requester 0 highest).
// Every input is free. The block has no state, so each property is proved for every request
// vector in one step (k-induction of depth 1). clk_i and rst_ni only sample the concurrent form
// of the properties in simulation.
//   GntOneHot0        at most one grant
//   GntOnlyRequested  no grant to a requester that does not request
//   GntWhenRequested  a grant whenever some requester requests
//   GntLowest         the grant is the lowest-index request
//   IdxMatchesGnt     gnt_idx_o is the index of the grant, zero without a request
`include "idscp_fv.svh"

module idscp_fv_prio_arb #(
    parameter int unsigned N = 2,
    localparam int unsigned IdxWidth = (N > 1) ? $clog2(N) : 1
) (
    input logic         clk_i,
    input logic         rst_ni,
    input logic [N-1:0] req_i
);

  logic [       N-1:0] gnt;
  logic [IdxWidth-1:0] gnt_idx;

  idscp_prio_arb #(
      .N(N)
  ) u_dut (
      .req_i    (req_i),
      .gnt_o    (gnt),
      .gnt_idx_o(gnt_idx)
  );

  // Lowest set bit of the request vector.
  logic [N-1:0] lowest_req;
  assign lowest_req = req_i & ~(req_i - 1'b1);

  logic [N-1:0] idx_onehot;
  assign idx_onehot = N'(1) << gnt_idx;

  `FV_ASSERT(GntOneHot0, (gnt & (gnt - 1'b1)) == '0)
  `FV_ASSERT(GntOnlyRequested, (gnt & ~req_i) == '0)
  `FV_ASSERT(GntWhenRequested, (req_i == '0) || (gnt != '0))
  `FV_ASSERT(GntLowest, gnt == lowest_req)
  `FV_ASSERT(IdxMatchesGnt, (gnt == '0) ? (gnt_idx == '0) : (idx_onehot == gnt))

endmodule
