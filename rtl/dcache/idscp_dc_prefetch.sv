// idscp_dc_prefetch: line prefetcher (allocation decision in stage W) and its pending prefetch.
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
// Pending prefetch: a checked target that cannot allocate in its trigger's cycle (no room, the
// spacing, a waiting demand miss) is kept in one register, with its hart and distance, when the
// register is empty (not the target of a demand miss that allocates: its hart waits for the
// miss, and a prefetch between the fills of a hart's misses would change their victims); it
// allocates in the first later cycle in which the same rules hold and no trigger or other
// request allocates, so a prefetch does not wait for its stream's next load after an MSHR frees.
// It is dropped when any allocation takes its line (no line is filled twice: the target was not
// cached and not in flight when checked, and it can enter the cache only through an
// allocation), after PendLife cycles, or when prefetching is off. It waits while the eviction
// buffer holds its line (a store of a write-back segment written around as a partial line write
// passes the eviction buffer without its line being cached: memory is not yet written) or an
// exclusive sequence keeps its line out of the cache.
// Latency: combinational from the trigger and the pending register's flops; the allocation takes
// effect at the clock edge.
`include "idscp_assert.svh"

module idscp_dc_prefetch #(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain,
    localparam int unsigned N = Cfg.num_cmp_harts,
    localparam int unsigned HIdxW = (N > 1) ? $clog2(N) : 1
) (
    // Clock and reset
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 enable_i,
    // Trigger: cacheable demand load in W with its target check; the eviction buffer does not
    // hold the target
    input  logic                                 trig_valid_i,
    input  idscp_dc_pkg::line_addr_t             trig_line_i,
    input  logic                                 trig_far_i,
    input  logic                     [HIdxW-1:0] trig_hidx_i,
    input  logic                                 next_free_i,
    input  logic                                 next_mshr_match_i,
    input  logic                                 trig_ok_i,
    // Neither the eviction buffer nor an exclusive sequence holds the pending prefetch's line
    input  logic                                 pend_ok_i,
    // MSHR state; another request (demand miss, write-allocate) allocates in this cycle; the
    // allocation of this cycle (any request) and its line
    input  logic                                 demand_alloc_i,
    input  logic                                 mshr_free_i,
    input  logic                     [    N-1:0] mshr_far_ok_i,
    input  logic                                 mshr_waiting_i,
    input  logic                                 alloc_valid_i,
    input  idscp_dc_pkg::line_addr_t             alloc_line_i,
    // Allocation: the trigger's target, or the pending prefetch with its hart
    output logic                                 pf_alloc_o,
    output idscp_dc_pkg::line_addr_t             pf_line_o,
    output logic                                 pend_alloc_o,
    output idscp_dc_pkg::line_addr_t             pend_line_o,
    output logic                     [HIdxW-1:0] pend_hidx_o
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
  // Cycles a pending prefetch is kept: about half a line of a stream that loads a word every
  // fourth cycle. Four streams free an entry every seven cycles on average (each entry lives 28),
  // so a pending target allocates well within it; one blocked longer is dropped.
  localparam int unsigned PendLife = 15;
  localparam int unsigned PendAgeW = $clog2(PendLife + 1);

  logic                      same_seg;
  logic                      room;
  logic                      trig_cand;  // the trigger's target is checked and free
  logic       [  SpaceW-1:0] space_q;  // cycles to wait after the last allocation
  logic                      pend_valid_q;
  line_addr_t                pend_line_q;
  logic       [   HIdxW-1:0] pend_hidx_q;
  logic                      pend_far_q;
  logic       [PendAgeW-1:0] pend_age_q;
  logic                      pend_room;
  logic                      pend_load;
  logic                      pend_drop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      space_q <= '0;
    end else if (alloc_valid_i) begin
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
  assign room = trig_far_i ? mshr_far_ok_i[trig_hidx_i] : mshr_free_i;
  assign pf_line_o = trig_line_i + (trig_far_i ? LineAddrW'(PfFar) : LineAddrW'(PfNear));
  assign trig_cand = enable_i && trig_valid_i && same_seg && next_free_i && !next_mshr_match_i
                     && trig_ok_i;
  assign pf_alloc_o = trig_cand && room && !demand_alloc_i && !mshr_waiting_i && (space_q == '0);

  // The pending prefetch takes the allocation only in a cycle that nothing else takes, under the
  // same rules (its room from its own hart and distance). Its hart and epoch go to the MSHR.
  assign pend_room = pend_far_q ? mshr_far_ok_i[pend_hidx_q] : mshr_free_i;
  assign pend_alloc_o = enable_i && pend_valid_q && pend_ok_i && pend_room && !demand_alloc_i
                        && !pf_alloc_o && !mshr_waiting_i && (space_q == '0);
  assign pend_line_o = pend_line_q;
  assign pend_hidx_o = pend_hidx_q;

  // Kept: a checked target that did not allocate (not a demand miss's), while the register is
  // empty or frees now. Dropped: allocated, its line taken by any allocation, too old, or
  // prefetching off.
  assign pend_drop = pend_alloc_o || !enable_i || (pend_age_q == '0)
                     || (alloc_valid_i && (alloc_line_i == pend_line_q));
  assign pend_load = trig_cand && !pf_alloc_o && !demand_alloc_i && (!pend_valid_q || pend_drop)
                     && !(alloc_valid_i && (alloc_line_i == pf_line_o));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q <= 1'b0;
      pend_age_q   <= '0;
    end else if (pend_load) begin
      pend_valid_q <= 1'b1;
      pend_age_q   <= PendAgeW'(PendLife);
    end else if (pend_valid_q) begin
      pend_valid_q <= !pend_drop;
      pend_age_q   <= pend_age_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pend_load) begin
      pend_line_q <= pf_line_o;
      pend_hidx_q <= trig_hidx_i;
      pend_far_q  <= trig_far_i;
    end
  end

  `IDSCP_ASSERT(a_alloc_free, pf_alloc_o |-> (mshr_free_i && !demand_alloc_i), clk_i, rst_ni)
  `IDSCP_ASSERT(a_pend_alloc_free, pend_alloc_o |-> (mshr_free_i && !demand_alloc_i), clk_i, rst_ni)
  `IDSCP_ASSERT(a_pf_onehot, $onehot0({pf_alloc_o, pend_alloc_o}), clk_i, rst_ni)

endmodule
