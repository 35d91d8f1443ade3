// idscp_reset_sync: reset synchronizer, asynchronous assertion and synchronous deassertion.
// Function: rst_no goes low as soon as rst_ni goes low and goes high on the second rising edge of
// clk_i after rst_ni has risen. With test_en_i high (scan test) rst_no follows rst_ni directly so
// that the tester controls the reset.
// Latency: assertion is combinational; deassertion two clk_i cycles; no handshake.
`include "idscp_assert.svh"

module idscp_reset_sync (
    // Destination clock, asynchronous reset input
    input  logic clk_i,
    input  logic rst_ni,
    // Scan test mode: bypass the synchronizer
    input  logic test_en_i,
    // Synchronized reset, active low
    output logic rst_no
);

  localparam int unsigned Stages = 2;

  (* async_reg = "true" *) logic [Stages-1:0] sync_q;

  // A constant one shifts in after reset; the last stage releases the reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[Stages-2:0], 1'b1};
    end
  end

  // The input also gates the output so that the assertion is combinational even before the
  // first clock edge (the flops reset at once as well, this only removes the dependency on the
  // asynchronous reset pin of the last stage).
  assign rst_no = test_en_i ? rst_ni : (rst_ni && sync_q[Stages-1]);

  // Deassertion comes only after rst_ni has been high for the synchronizer depth. The check is
  // not disabled by reset, so it watches the release itself.
  `IDSCP_ASSERT(ReleaseDelayed, (!test_en_i && !$past(rst_ni)) |-> !rst_no, clk_i, 1'b1)
  `IDSCP_ASSERT(AssertFollowsInput, !rst_ni |-> !rst_no, clk_i, 1'b1)
  `IDSCP_ASSERT_KNOWN(RstKnown, rst_no, clk_i, rst_ni)

endmodule
