// idscp_dc_prefetch: next-line prefetcher, one stream per compute hart.
// Function: a demand load of hart h that allocates an MSHR for line L, or that touches the line
// last prefetched for h, requests a probe of line L + 1 (inside the same 4 KB page). A probe is a
// lookup through a free array cycle; at W it allocates an MSHR only if the line is neither cached
// nor being filled and at least two MSHRs are free, so a demand miss always finds one. Each hart
// holds one pending probe; a newer trigger replaces it. The probe's line becomes the hart's last
// prefetched line.
// Latency: a probe can be requested the cycle after its trigger.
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
    // Trigger from a demand load in W
    input  logic                                 trig_valid_i,
    input  logic                     [HIdxW-1:0] trig_idx_i,
    input  idscp_dc_pkg::line_addr_t             trig_line_i,
    input  logic                                 trig_alloc_i,
    // Probe request into the array port
    output logic                                 pf_valid_o,
    output logic                     [HIdxW-1:0] pf_idx_o,
    output idscp_dc_pkg::line_addr_t             pf_line_o,
    input  logic                                 pf_gnt_i,
    // Probe reaching W
    input  logic                                 res_valid_i,
    input  logic                     [HIdxW-1:0] res_idx_i,
    input  idscp_dc_pkg::line_addr_t             res_line_i
);

  import idscp_dc_pkg::*;

  `IDSCP_STATIC_ASSERT(g_cfg_check, idscp_cfg_pkg::cfg_check(Cfg), "idscp_dc_prefetch: bad Cfg")

  localparam int unsigned PageLineBits = 12 - LineOffW;  // line bits inside a 4 KB page

  logic       [N-1:0] pend_q;
  logic       [N-1:0] last_valid_q;
  line_addr_t         pend_line_q  [N];
  line_addr_t         last_q       [N];

  logic               trig_fire;
  line_addr_t         next_line;
  logic               same_page;

  assign next_line = trig_line_i + 1'b1;
  assign same_page = (trig_line_i[PageLineBits-1:0] != '1);
  assign trig_fire = enable_i && trig_valid_i && same_page
                     && (trig_alloc_i
                         || (last_valid_q[trig_idx_i] && (last_q[trig_idx_i] == trig_line_i)));

  always_comb begin
    pf_idx_o = '0;
    for (int h = N - 1; h >= 0; h--) begin
      if (pend_q[h]) begin
        pf_idx_o = HIdxW'(h);
      end
    end
  end
  assign pf_valid_o = enable_i && (|pend_q);
  assign pf_line_o  = pend_line_q[pf_idx_o];

  for (genvar h = 0; h < N; h++) begin : g_hart
    logic trig_here;
    assign trig_here = trig_fire && (trig_idx_i == HIdxW'(h));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pend_q[h] <= 1'b0;
        last_valid_q[h] <= 1'b0;
      end else begin
        if (trig_here) begin
          pend_q[h] <= 1'b1;
        end else if ((pf_gnt_i && (pf_idx_o == HIdxW'(h))) || !enable_i) begin
          pend_q[h] <= 1'b0;
        end
        if (res_valid_i && (res_idx_i == HIdxW'(h))) begin
          last_valid_q[h] <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (trig_here) begin
        pend_line_q[h] <= next_line;
      end
      if (res_valid_i && (res_idx_i == HIdxW'(h))) begin
        last_q[h] <= res_line_i;
      end
    end
  end

  `IDSCP_ASSERT(a_gnt_valid, pf_gnt_i |-> pf_valid_o, clk_i, rst_ni)

endmodule
