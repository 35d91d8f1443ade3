// idscp_tmr_vote: bitwise two-out-of-three majority voter.
// Function: q_o[i] is the value held by at least two of a_i[i], b_i[i], c_i[i]. err_o is high
// when any bit of the three inputs disagrees (one upset copy is masked by the vote and reported).
// Latency: purely combinational, no handshake.
`include "idscp_assert.svh"

module idscp_tmr_vote #(
    parameter int unsigned Width = 1
) (
    // Three copies of the same value
    input  logic [Width-1:0] a_i,
    input  logic [Width-1:0] b_i,
    input  logic [Width-1:0] c_i,
    // Voted value and disagreement flag
    output logic [Width-1:0] q_o,
    output logic             err_o
);

  `IDSCP_STATIC_ASSERT(g_width_check, Width >= 1, "idscp_tmr_vote: Width must be at least 1")

  assign q_o   = (a_i & b_i) | (a_i & c_i) | (b_i & c_i);
  assign err_o = |((a_i ^ b_i) | (a_i ^ c_i));

  // No output bit may differ from two of the three copies, and the flag is raised exactly when
  // the copies are not all equal.
  `IDSCP_ASSERT_FINAL(
      VoteIsMajority,
      (((q_o ^ a_i) & ((q_o ^ b_i) | (q_o ^ c_i))) | ((q_o ^ b_i) & (q_o ^ c_i))) == '0,
      "an output bit differs from two of the three copies")
  `IDSCP_ASSERT_FINAL(ErrFlagsDisagreement, err_o == !((a_i == b_i) && (b_i == c_i)),
                      "the error flag does not match the disagreement of the copies")

endmodule
