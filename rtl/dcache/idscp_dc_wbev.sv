// idscp_dc_wbev: two sources of one write-back error event kind onto the serialiser's one input
// (Cfg.wb_dcache): the eviction buffer's events (evb_*: a written-back word) and the store update
// pipeline's (up_*: a dirty line lost, a clean line dropped, a scrubber correction).
// Function: an eviction buffer event goes out in its cycle. A pipeline event goes out in its cycle
// when the eviction buffer raises none; otherwise it is held in a one-entry register and goes out
// in the first cycle without an eviction buffer event. A pipeline event that arrives while one is
// held and cannot go out is dropped, as the serialiser drops an event of a kind already pending
// (pipeline events come from line operations, at least four cycles apart; the eviction buffer
// raises at most one event of a kind per entry written back).
// Latency: combinational for an event that goes out in its cycle; a held event one cycle or more.
`include "idscp_assert.svh"

module idscp_dc_wbev (
    // Clock and reset
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // Eviction buffer event
    input  logic                   evb_valid_i,
    input  idscp_pkg::addr_t       evb_addr_i,
    input  logic             [6:0] evb_syndrome_i,
    // Store update pipeline event
    input  logic                   up_valid_i,
    input  idscp_pkg::addr_t       up_addr_i,
    input  logic             [6:0] up_syndrome_i,
    // Towards the serialiser
    output logic                   valid_o,
    output idscp_pkg::addr_t       addr_o,
    output logic             [6:0] syndrome_o
);

  import idscp_pkg::*;

  logic        hold_q;
  addr_t       hold_addr_q;
  logic  [6:0] hold_syn_q;
  logic        hold_load;  // the arriving pipeline event is held

  // The held event goes before a new one; a new one is held when the eviction buffer's event goes
  // out with the register free, or when the held one leaves in this cycle.
  assign hold_load = up_valid_i && (hold_q ? !evb_valid_i : evb_valid_i);

  assign valid_o = evb_valid_i || hold_q || up_valid_i;
  assign addr_o = evb_valid_i ? evb_addr_i : hold_q ? hold_addr_q : up_addr_i;
  assign syndrome_o = evb_valid_i ? evb_syndrome_i : hold_q ? hold_syn_q : up_syndrome_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
    end else begin
      hold_q <= (hold_q && evb_valid_i) || hold_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (hold_load) begin
      hold_addr_q <= up_addr_i;
      hold_syn_q  <= up_syndrome_i;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  `IDSCP_ASSERT_KNOWN(a_hold_known, hold_q, clk_i, rst_ni)
  // A held event is not replaced: it stays until it goes out.
  `IDSCP_ASSERT(a_hold_kept, (hold_q && evb_valid_i) |=> (hold_q && $stable(hold_addr_q)), clk_i,
                rst_ni)
  `IDSCP_COVER(c_hold, up_valid_i && evb_valid_i, clk_i, rst_ni)

endmodule
