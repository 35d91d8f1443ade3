// idscp_wdt_rst: resets of the watchdog's domain crossings.
// Function: derives one reset per domain for the handshake cells so that, after a reset of
// either domain alone, both sides of every cell are in reset at the same time (the rule of
// idscp_cdc_handshake). xrst_aon_no (clk_aon side): rst_core_ni through idscp_reset_sync and
// idscp_sync on clk_aon (reset by rst_aon_ni to 0), then the majority of the last three samples;
// low while the always-on domain is in reset or sees the core domain in reset, and it changes
// only just after a clk_aon edge (apart from rst_aon_ni). xrst_core_no (clk_core side): a
// register fed by xrst_aon_no through idscp_sync on clk_core and the same majority; after
// rst_core_ni it rises only once the filtered xrst_aon_no has been seen low since that reset and
// high again, so the clk_core side leaves reset after the clk_aon side. One flipped synchronizer
// stage changes one sample, which the majority masks. Every other register is triplicated.
// test_en_i (scan) bypasses both: the domain resets drive the cells directly.
// up_aon_o and up_core_o are the same levels for logic: they leave out the domain reset nets
// (whose registers are in reset then anyway), so no reset net with its fan-out reaches a data
// path; both are high in scan test mode.
// Latency: xrst_aon_no falls 2 to 3 clk_aon cycles after rst_core_ni falls and rises 4 to 5
// after it rises (3 after rst_aon_ni rises); xrst_core_no follows xrst_aon_no 3 to 4 clk_core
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
    output logic xrst_core_no,
    // The crossing-up levels for logic, without the domain resets: clk_aon side, clk_core side
    output logic up_aon_o,
    output logic up_core_o,
    // Voter disagreements of the registers of each side
    output logic err_aon_o,
    output logic err_core_o
);

  // Samples kept after a synchronizer: with its output they form the three-sample majority.
  localparam int unsigned HistW = 2;

  function automatic logic maj3(logic a, logic b, logic c);
    return (a & b) | (a & c) | (b & c);
  endfunction

  // ------------------------------- clk_aon side --------------------------------------------
  logic core_rst_aon_n;  // rst_core_ni, asserted asynchronously, released on clk_aon
  logic core_up_sync;  // the same level, sampled at clk_aon edges
  logic [HistW-1:0] core_up_hist_q;
  logic core_up_aon;  // majority of the last three samples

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
      .q_o   (core_up_sync)
  );

  idscp_tmr_reg #(
      .Width(HistW)
  ) u_core_up_hist_q (
      .clk_i (clk_aon_i),
      .rst_ni(rst_aon_ni),
      .en_i  (1'b1),
      .d_i   ({core_up_hist_q[0], core_up_sync}),
      .q_o   (core_up_hist_q),
      .err_o (err_aon_o)
  );

  // A flipped stage of either synchronizer gives one wrong sample, which the majority masks. A
  // core reset gives at least two low samples (the reset synchronizer releases two clk_aon
  // edges after rst_core_ni rises), three when it lasts a clk_aon cycle or longer; the majority
  // takes two, so a flip next to a reset of at least one clk_aon cycle does not hide it. The
  // majority of three monotonic inputs of which at most one differs does not glitch.
  assign core_up_aon = maj3(core_up_sync, core_up_hist_q[0], core_up_hist_q[1]);
  // rst_aon_ni also gates the output, so that it is low from the start of the reset, before the
  // first clk_aon edge (as in idscp_reset_sync).
  assign xrst_aon_no = test_en_i ? rst_aon_ni : (rst_aon_ni && core_up_aon);
  // core_up_aon is low while rst_aon_ni is asserted (its registers reset to 0).
  assign up_aon_o    = test_en_i || core_up_aon;

  // ------------------------------- clk_core side -------------------------------------------
  logic aon_up_sync;  // xrst_aon_no sampled at clk_core edges
  logic [HistW-1:0] aon_up_hist_q;
  logic aon_up_core;  // majority of the last three samples
  logic seen_low_d;
  logic seen_low_q;  // aon_up_core seen low since the last rst_core_ni
  logic core_up_d;
  logic core_up_q;
  logic err_hist;
  logic err_seen_low;
  logic err_core_up;

  // Reset value 1: right after rst_core_ni the synchronizer's own reset value is never taken for
  // the always-on side having seen the reset.
  idscp_sync #(
      .Width     (1),
      .ResetValue(1'b1)
  ) u_aon_up_core (
      .clk_i (clk_core_i),
      .rst_ni(rst_core_ni),
      .d_i   (core_up_aon),
      .q_o   (aon_up_sync)
  );

  idscp_tmr_reg #(
      .Width     (HistW),
      .ResetValue('1)
  ) u_aon_up_hist_q (
      .clk_i (clk_core_i),
      .rst_ni(rst_core_ni),
      .en_i  (1'b1),
      .d_i   ({aon_up_hist_q[0], aon_up_sync}),
      .q_o   (aon_up_hist_q),
      .err_o (err_hist)
  );

  assign aon_up_core = maj3(aon_up_sync, aon_up_hist_q[0], aon_up_hist_q[1]);
  assign seen_low_d  = seen_low_q || !aon_up_core;
  assign core_up_d   = seen_low_q && aon_up_core;

  idscp_tmr_reg #(
      .Width(1)
  ) u_seen_low_q (
      .clk_i (clk_core_i),
      .rst_ni(rst_core_ni),
      .en_i  (1'b1),
      .d_i   (seen_low_d),
      .q_o   (seen_low_q),
      .err_o (err_seen_low)
  );

  // The crossing reset of the clk_core side is the vote of three copies loaded alike: it
  // changes once per transition and does not glitch when one copy is upset.
  idscp_tmr_reg #(
      .Width(1)
  ) u_core_up_q (
      .clk_i (clk_core_i),
      .rst_ni(rst_core_ni),
      .en_i  (1'b1),
      .d_i   (core_up_d),
      .q_o   (core_up_q),
      .err_o (err_core_up)
  );

  assign xrst_core_no = test_en_i ? rst_core_ni : (rst_core_ni && core_up_q);
  // core_up_q is low while rst_core_ni is asserted (reset value 0).
  assign up_core_o    = test_en_i || core_up_q;
  assign err_core_o   = err_hist || err_seen_low || err_core_up;

  // ------------------------------- assertions ----------------------------------------------
  // The clk_core side leaves reset only while the clk_aon side is seen out of reset, and only
  // after it was seen in reset since the core reset.
  `IDSCP_ASSERT(a_core_after_aon, $rose(core_up_q) |-> ($past(aon_up_core) && $past(seen_low_q)),
                clk_core_i, rst_core_ni)
  // The clk_core side follows the clk_aon side into reset.
  `IDSCP_ASSERT(a_core_follows, !aon_up_core |=> !core_up_q, clk_core_i, rst_core_ni)
  // The always-on side is in reset while it sees the core domain in reset for two samples.
  `IDSCP_ASSERT(a_aon_follows, !core_rst_aon_n [* 2] |-> ##2 !core_up_aon, clk_aon_i, rst_aon_ni)
  `IDSCP_ASSERT_KNOWN(a_xrst_aon_known, xrst_aon_no, clk_aon_i, rst_aon_ni)
  `IDSCP_ASSERT_KNOWN(a_xrst_core_known, xrst_core_no, clk_core_i, rst_core_ni)
  // Outside scan test mode each logic level is its crossing reset while the domain is out of
  // reset.
  `IDSCP_ASSERT(a_up_aon_eq, !test_en_i |-> (up_aon_o == xrst_aon_no), clk_aon_i, rst_aon_ni)
  `IDSCP_ASSERT(a_up_core_eq, !test_en_i |-> (up_core_o == xrst_core_no), clk_core_i, rst_core_ni)

endmodule
