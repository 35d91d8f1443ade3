// idscp_wdt_rst: resets of the watchdog's domain crossings.
// Function: derives one reset per domain for the handshake cells so that, after a reset of
// either domain alone, both sides of every cell are in reset at the same time (the rule of
// idscp_cdc_handshake). xrst_aon_no (clk_aon side): rst_core_ni through idscp_reset_sync and
// idscp_sync on clk_aon (reset by rst_aon_ni to 0); low while the always-on domain is in reset
// or sees the core domain in reset, and it changes only just after a clk_aon edge (apart from
// rst_aon_ni). xrst_core_no (clk_core side): a flop fed by xrst_aon_no through idscp_sync on
// clk_core; after rst_core_ni it rises only once the synchronized xrst_aon_no has been seen low
// since that reset and high again, so the clk_core side leaves reset after the clk_aon side.
// test_en_i (scan) bypasses both: the domain resets drive the cells directly.
// Latency: xrst_aon_no falls 1 to 2 clk_aon cycles after rst_core_ni falls and rises 3 to 4
// after it rises (2 after rst_aon_ni rises); xrst_core_no follows xrst_aon_no 2 to 3 clk_core
// cycles later. No handshake.
`include "idscp_assert.svh"

module idscp_wdt_rst (
    // Core clock domain
    input  logic clk_core_i,
    input  logic rst_core_ni,
    // Always-on domain
    input  logic clk_aon_i,
    input  logic rst_aon_ni,
    // Scan test mode
    input  logic test_en_i,
    // Crossing resets, active low: clk_aon side and clk_core side
    output logic xrst_aon_no,
    output logic xrst_core_no
);

  // ------------------------------- clk_aon side --------------------------------------------
  logic core_rst_aon_n;  // rst_core_ni, asserted asynchronously, released on clk_aon
  logic core_up_aon;  // the same level, asserted and released at clk_aon edges

  idscp_reset_sync u_core_rst_aon (
      .clk_i    (clk_aon_i),
      .rst_ni   (rst_core_ni),
      .test_en_i(1'b0),
      .rst_no   (core_rst_aon_n)
  );

  // The reset synchronizer's output falls at any time; this second synchronizer makes the
  // crossing reset change only at clk_aon edges, so that no always-on register sees an access
  // or an event disappear within a cycle.
  idscp_sync #(
      .Width     (1),
      .ResetValue(1'b0)
  ) u_core_up_aon (
      .clk_i (clk_aon_i),
      .rst_ni(rst_aon_ni),
      .d_i   (core_rst_aon_n),
      .q_o   (core_up_aon)
  );

  assign xrst_aon_no = test_en_i ? rst_aon_ni : core_up_aon;

  // ------------------------------- clk_core side -------------------------------------------
  logic aon_up_core;  // xrst_aon_no synchronized to clk_core
  logic seen_low_d;
  logic seen_low_q;  // aon_up_core seen low since the last rst_core_ni
  logic core_up_d;
  logic core_up_q;

  // Reset value 1: right after rst_core_ni the synchronizer's own reset value is never taken for
  // the always-on side having seen the reset.
  idscp_sync #(
      .Width     (1),
      .ResetValue(1'b1)
  ) u_aon_up_core (
      .clk_i (clk_core_i),
      .rst_ni(rst_core_ni),
      .d_i   (core_up_aon),
      .q_o   (aon_up_core)
  );

  assign seen_low_d = seen_low_q || !aon_up_core;
  assign core_up_d  = seen_low_q && aon_up_core;

  always_ff @(posedge clk_core_i or negedge rst_core_ni) begin : p_core_up_q
    if (!rst_core_ni) begin
      seen_low_q <= 1'b0;
      core_up_q  <= 1'b0;
    end else begin
      seen_low_q <= seen_low_d;
      core_up_q  <= core_up_d;
    end
  end

  assign xrst_core_no = test_en_i ? rst_core_ni : core_up_q;

  // ------------------------------- assertions ----------------------------------------------
  // The clk_core side leaves reset only while the clk_aon side is seen out of reset, and only
  // after it was seen in reset since the core reset.
  `IDSCP_ASSERT(a_core_after_aon, $rose(core_up_q) |-> ($past(aon_up_core) && $past(seen_low_q)),
                clk_core_i, rst_core_ni)
  // The clk_core side follows the clk_aon side into reset.
  `IDSCP_ASSERT(a_core_follows, !aon_up_core |=> !core_up_q, clk_core_i, rst_core_ni)
  // The always-on side is in reset while it sees the core domain in reset.
  `IDSCP_ASSERT(a_aon_follows, !core_rst_aon_n |-> ##2 !core_up_aon, clk_aon_i, rst_aon_ni)
  `IDSCP_ASSERT_KNOWN(a_xrst_aon_known, xrst_aon_no, clk_aon_i, rst_aon_ni)
  `IDSCP_ASSERT_KNOWN(a_xrst_core_known, xrst_core_no, clk_core_i, rst_core_ni)

endmodule
