// idscp_clock_gate: integrated clock gate (ICG) wrapper.
// Function: clk_o = clk_i while the enable (en_i || test_en_i) is high. The enable is captured
// while clk_i is low and held while clk_i is high, so clk_o has no glitches and no shortened
// pulses. en_i must come from flops clocked by the rising edge of clk_i (it then settles during
// the high phase). test_en_i forces the clock on for scan test.
// The behavioural model captures the enable on the falling edge of clk_i, which is equivalent to
// the transparent-low latch of an ICG for such an enable and keeps the RTL free of latches. With
// IDSCP_ASAP7_MACROS defined the wrapper instantiates the ASAP7 ICG cell.
// Latency: an enable change at a rising edge affects clk_o from the next rising edge on.
`include "idscp_assert.svh"

module idscp_clock_gate (
    // Free-running clock
    input  logic clk_i,
    // Functional and scan-test enables
    input  logic en_i,
    input  logic test_en_i,
    // Gated clock
    output logic clk_o
);

`ifdef IDSCP_ASAP7_MACROS

  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk_i),
      .ENA (en_i),
      .SE  (test_en_i),
      .GCLK(clk_o)
  );

`else

  logic en_q;

  // Enable register on the falling edge: no reset, the gate follows the enable after one low
  // phase of clk_i.
  always_ff @(negedge clk_i) begin
    en_q <= en_i || test_en_i;
  end

  assign clk_o = clk_i && en_q;

`endif

  // The gated clock is low while the free-running clock is low (sampled just before each rising
  // edge of clk_i).
  `IDSCP_ASSERT(LowWhileClockLow, !clk_o, clk_i, 1'b1)
  `IDSCP_ASSERT_KNOWN(EnKnown, {en_i, test_en_i}, clk_i, 1'b1)

endmodule
