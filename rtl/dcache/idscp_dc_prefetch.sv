// idscp_dc_prefetch: next-line prefetcher (allocation decision in stage W).
// Function: every cacheable demand load (pipeline request or replay) of line L that reaches W is
// a trigger for line L + 1 inside the same 4 KB page. Its lookup checked L + 1 for free in the
// other tag bank (next-line check) and against the MSHRs in M (next_free_i: checked, not found);
// in W the MSHRs are matched again (entries allocated since M). The prefetch allocates an MSHR
// for L + 1 (critical doubleword 0, the trigger's hart) when the check found nothing, a free MSHR
// exists, the W-stage demand request does not allocate in the same cycle and no parked load waits
// for an MSHR: a prefetch never displaces a demand miss. A trigger whose check could not be made
// (its bank was taken by a write) is dropped; the next load of the line triggers again.
// Latency: combinational; the allocation takes effect at the clock edge.
`include "idscp_assert.svh"

module idscp_dc_prefetch #(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain
) (
    // Clock and reset (assertions)
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     enable_i,
    // Trigger: cacheable demand load in W with its next-line check
    input  logic                     trig_valid_i,
    input  idscp_dc_pkg::line_addr_t trig_line_i,
    input  logic                     next_free_i,
    input  logic                     next_mshr_match_i,
    // MSHR state
    input  logic                     demand_alloc_i,
    input  logic                     mshr_free_i,
    input  logic                     mshr_waiting_i,
    // Allocation
    output logic                     pf_alloc_o,
    output idscp_dc_pkg::line_addr_t pf_line_o
);

  import idscp_dc_pkg::*;

  `IDSCP_STATIC_ASSERT(g_cfg_check, idscp_cfg_pkg::cfg_check(Cfg), "idscp_dc_prefetch: bad Cfg")

  localparam int unsigned PageLineBits = 12 - LineOffW;  // line bits inside a 4 KB page

  logic same_page;

  assign same_page = (trig_line_i[PageLineBits-1:0] != '1);
  assign pf_line_o = trig_line_i + 1'b1;
  assign pf_alloc_o = enable_i && trig_valid_i && same_page && next_free_i
                      && !next_mshr_match_i && mshr_free_i && !demand_alloc_i && !mshr_waiting_i;

  `IDSCP_ASSERT(a_alloc_free, pf_alloc_o |-> (mshr_free_i && !demand_alloc_i), clk_i, rst_ni)

endmodule
