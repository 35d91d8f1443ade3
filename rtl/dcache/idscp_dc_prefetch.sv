// idscp_dc_prefetch: line prefetcher (allocation decision in stage W).
// Function: every cacheable demand load (pipeline request or replay) of line L that reaches W is
// a trigger. A load of an even word targets line L + PfNear (1), a load of an odd word line
// L + PfFar (5) when the MSHRs allow far prefetches for its hart (checked in X: a free MSHR and
// none in use by another hart), else L + 1: a single stream keeps up to five lines ahead of its
// loads, several streams one line each. The target may lie in the next 4 KB page (there is no
// address translation; a line burst never crosses a page), not in the next 256 MB segment (other
// attributes). The lookup checked the target for free in the other tag bank and against the
// MSHRs in M (next_free_i: checked, not found); in W the MSHRs are matched again (entries
// allocated since M). The prefetch allocates an MSHR for the target (critical doubleword 0, the
// trigger's hart) when the check found nothing, the room rule holds, the W-stage demand request
// does not allocate in the same cycle, no parked load waits for an MSHR (a prefetch never
// displaces a demand miss) and no MSHR was allocated in the last three cycles (prefetch requests
// a burst apart, so that their bursts do not interleave with the fill before them). Every lookup
// makes the check (the tag RAMs have their own write ports).
// Latency: combinational from the trigger; the allocation takes effect at the clock edge.
`include "idscp_assert.svh"

module idscp_dc_prefetch #(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain
) (
    // Clock and reset (assertions)
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     enable_i,
    // Trigger: cacheable demand load in W with its target check
    input  logic                     trig_valid_i,
    input  idscp_dc_pkg::line_addr_t trig_line_i,
    input  logic                     trig_far_i,
    input  logic                     next_free_i,
    input  logic                     next_mshr_match_i,
    // MSHR state
    input  logic                     demand_alloc_i,
    input  logic                     mshr_free_i,
    input  logic                     mshr_far_ok_i,
    input  logic                     mshr_waiting_i,
    // Allocation
    output logic                     pf_alloc_o,
    output idscp_dc_pkg::line_addr_t pf_line_o
);

  import idscp_dc_pkg::*;

  `IDSCP_STATIC_ASSERT(g_cfg_check, idscp_cfg_pkg::cfg_check(Cfg), "idscp_dc_prefetch: bad Cfg")

  // Line bits inside a segment (the segment table's unit)
  localparam int unsigned SegLineBits = idscp_pkg::SegmentBits - LineOffW;
  // Last line of a segment whose line + 1 (near), line + 5 (far) is still in the segment
  localparam logic [SegLineBits-1:0] LastNear = '1;
  localparam logic [SegLineBits-1:0] LastFar = LastNear - SegLineBits'(PfFar);
  // Cycles a prefetch keeps after any allocation: a burst's beats (DwordsPerLine). A prefetch
  // requested closer to the fill before it would interleave its burst with that one's, which
  // delays the earlier line's last beat and so keeps its MSHR longer.
  localparam int unsigned SpaceW = $clog2(DwordsPerLine);

  logic              same_seg;
  logic              room;
  logic [SpaceW-1:0] space_q;  // cycles to wait after the last allocation

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      space_q <= '0;
    end else if (demand_alloc_i || pf_alloc_o) begin
      space_q <= SpaceW'(DwordsPerLine - 1);
    end else if (space_q != '0) begin
      space_q <= space_q - 1'b1;
    end
  end

  // From the trigger's flops, in parallel with the target's add.
  assign same_seg = trig_far_i ? (trig_line_i[SegLineBits-1:0] <= LastFar)
                  : (trig_line_i[SegLineBits-1:0] != LastNear);
  // Far targets only while no other hart has a fill in flight (checked in X and again here):
  // several streams share the MSHRs one line ahead each, a single stream takes them for the lines
  // further ahead.
  assign room = trig_far_i ? mshr_far_ok_i : mshr_free_i;
  assign pf_line_o = trig_line_i + (trig_far_i ? LineAddrW'(PfFar) : LineAddrW'(PfNear));
  assign pf_alloc_o = enable_i && trig_valid_i && same_seg && next_free_i
                      && !next_mshr_match_i && room && !demand_alloc_i && !mshr_waiting_i
                      && (space_q == '0);

  `IDSCP_ASSERT(a_alloc_free, pf_alloc_o |-> (mshr_free_i && !demand_alloc_i), clk_i, rst_ni)

endmodule
