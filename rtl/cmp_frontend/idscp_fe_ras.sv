// idscp_fe_ras: return-address stack of one compute hart (circular, Cfg.ras_entries deep).
// Function: ptr points at the top entry; top_o is that entry. push_i writes push_data_i at
// ptr + 1 and moves ptr up; pop_i moves ptr down. set_i (repair after a mispredict, a miss
// replay or a refetch) loads the pointer and wins over push and pop in the same cycle.
// wr_i rewrites one entry (return address of a mispredicted call); a push to the same entry in
// the same cycle wins. Overflow wraps and overwrites the oldest entry. All updates take effect
// at the clock edge; top_o is combinational from the registers. Entries reset to 0.
// Clock gating (Cfg.clock_gating): the entries are clocked through a clock gate opened by
// cg_en_i (from flops, a superset of every push and entry write, high from the first edge in
// reset on) or test_en_i; the pointer stays on clk_i.
`include "idscp_assert.svh"

module idscp_fe_ras #(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain,
    localparam int unsigned PtrW = $clog2(Cfg.ras_entries)
) (
    // Clock and reset
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // Clock gate of the entries: enable from flops, scan-test override
    input  logic                        cg_en_i,
    input  logic                        test_en_i,
    // Speculative push and pop (F1)
    input  logic                        push_i,
    input  idscp_pkg::addr_t            push_data_i,
    input  logic                        pop_i,
    // Pointer repair
    input  logic                        set_i,
    input  logic             [PtrW-1:0] set_ptr_i,
    // Entry repair
    input  logic                        wr_i,
    input  logic             [PtrW-1:0] wr_idx_i,
    input  idscp_pkg::addr_t            wr_data_i,
    // State
    output idscp_pkg::addr_t            top_o,
    output logic             [PtrW-1:0] ptr_o
);

  `IDSCP_STATIC_ASSERT(g_cfg_check, idscp_cfg_pkg::cfg_check(Cfg), "idscp_fe_ras: illegal Cfg")

  localparam int unsigned Entries = Cfg.ras_entries;
  localparam int unsigned DataW = idscp_pkg::AddrW - 1;  // return addresses are halfword aligned

  logic [DataW-1:0] entry_q                                                       [Entries];
  logic [ PtrW-1:0] ptr_q;
  logic [ PtrW-1:0] ptr_d;
  logic [ PtrW-1:0] push_idx;

  logic             unused_lsb;  // bit 0 of an instruction address is always zero

  assign unused_lsb = push_data_i[0] ^ wr_data_i[0];
  assign push_idx = ptr_q + 1'b1;
  assign top_o    = {entry_q[ptr_q], 1'b0};
  assign ptr_o    = ptr_q;

  always_comb begin
    ptr_d = ptr_q;
    if (set_i) begin
      ptr_d = set_ptr_i;
    end else if (push_i) begin
      ptr_d = push_idx;
    end else if (pop_i) begin
      ptr_d = ptr_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptr_q <= '0;
    end else begin
      ptr_q <= ptr_d;
    end
  end

  // Entries are reset: a return predicted before any call then targets address 0 (a known
  // value, corrected at resolution) instead of an unknown one.
  // Clock of the entries: gated while the caller's enable is low (RasGateComplete). The caller
  // keeps the gate open while the reset is asserted, so that the entries see clock edges in
  // reset: a simulator takes an asynchronous reset that is low from time zero only at an edge.
  logic clk_gated;

  if (Cfg.clock_gating) begin : g_cg
    idscp_clock_gate u_cg (
        .clk_i    (clk_i),
        .en_i     (cg_en_i),
        .test_en_i(test_en_i),
        .clk_o    (clk_gated)
    );

    `IDSCP_ASSERT(RasGateComplete, !cg_en_i |-> (!(push_i && !set_i) && !wr_i), clk_i, rst_ni)
    `IDSCP_ASSERT(RasGateOpenInReset, !rst_ni |=> cg_en_i, clk_i, 1'b1)
    `IDSCP_COVER(CovRasGateWake, !cg_en_i ##1 cg_en_i, clk_i, rst_ni)
  end else begin : g_no_cg
    logic unused_cg;
    assign unused_cg = ^{cg_en_i, test_en_i};
    assign clk_gated = clk_i;
  end

  for (genvar i = 0; i < Entries; i++) begin : g_entry
    always_ff @(posedge clk_gated or negedge rst_ni) begin
      if (!rst_ni) begin
        entry_q[i] <= '0;
      end else if (push_i && !set_i && (push_idx == PtrW'(i))) begin
        entry_q[i] <= push_data_i[idscp_pkg::AddrW-1:1];
      end else if (wr_i && (wr_idx_i == PtrW'(i))) begin
        entry_q[i] <= wr_data_i[idscp_pkg::AddrW-1:1];
      end
    end
  end

  `IDSCP_ASSERT(PushPopExclusive, !(push_i && pop_i), clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(CtrlKnown, {push_i, pop_i, set_i, wr_i}, clk_i, rst_ni)

endmodule
