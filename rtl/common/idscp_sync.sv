// idscp_sync: two-flop synchronizer for signals entering the clk_i domain.
// Function: each bit of d_i passes through two flops clocked by clk_i; q_o is the second flop.
// Use only for single-bit signals or for multi-bit signals that are Gray coded or held stable
// (for example under a handshake) while they cross. Asynchronous active-low reset to ResetValue.
// Latency: two to three clk_i cycles; no handshake.
`include "idscp_assert.svh"

module idscp_sync #(
    parameter int unsigned             Width      = 1,
    parameter logic        [Width-1:0] ResetValue = '0
) (
    // Destination clock and reset
    input  logic             clk_i,
    input  logic             rst_ni,
    // Asynchronous input, synchronized output
    input  logic [Width-1:0] d_i,
    output logic [Width-1:0] q_o
);

  `IDSCP_STATIC_ASSERT(g_width_check, Width >= 1, "idscp_sync: Width must be at least 1")

  // The first stage may go metastable; it resolves within one clk_i period.
  (* async_reg = "true" *)logic [Width-1:0] meta_q;
  (* async_reg = "true" *)logic [Width-1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= ResetValue;
      sync_q <= ResetValue;
    end else begin
      meta_q <= d_i;
      sync_q <= meta_q;
    end
  end

  assign q_o = sync_q;

  `IDSCP_ASSERT_KNOWN(QKnown, q_o, clk_i, rst_ni)
  // Each output bit is its input bit as sampled two edges earlier (the simulation has no
  // metastability). An asynchronous input bit that changes in the same time step as a clock edge
  // may already be taken by that edge, while the assertion samples its old value: then that bit
  // equals the input bit sampled one edge earlier. Checked bit by bit (the bits of a vector are
  // independent inputs), once the reset was released for the last two edges.
  `IDSCP_ASSERT(QIsDelayedInput, ($past(rst_ni, 2) && $past(rst_ni, 1)) |-> (((q_o ^ $past(d_i, 2)
                                 ) & (q_o ^ $past(d_i, 1))) == '0), clk_i, rst_ni)

endmodule
