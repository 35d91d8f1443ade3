// idscp_intc_search: highest-priority search of one interrupt target.
// Function: a source is a candidate of the target when it is eligible, enabled for the target
// and its priority is above the target's threshold. Stage 1 reduces each group of GroupSize
// sources to its highest-priority candidate (registered); stage 2 reduces the groups
// (registered). valid_o is high when some candidate exists; id_o is the candidate of highest
// priority, lowest source index on ties.
// Latency: valid_o and id_o in cycle c + 2 are the result for the inputs of cycle c.
`include "idscp_assert.svh"

module idscp_intc_search #(
    parameter int unsigned NumSrcs = 64
) (
    // Clock and reset
    input  logic                                                         clk_i,
    input  logic                                                         rst_ni,
    // Source state and target configuration (all from flops)
    input  logic [               NumSrcs-1:0]                            eligible_i,
    input  logic [               NumSrcs-1:0]                            enable_i,
    input  logic [               NumSrcs-1:0][idscp_intc_pkg::PrioW-1:0] prio_i,
    input  logic [ idscp_intc_pkg::PrioW-1:0]                            threshold_i,
    // Result
    output logic                                                         valid_o,
    output logic [idscp_intc_pkg::SrcIdW-1:0]                            id_o
);

  import idscp_intc_pkg::*;

  localparam int unsigned NumGroups = (NumSrcs + GroupSize - 1) / GroupSize;
  localparam int unsigned RootLeaves = (NumGroups <= 1) ? 1 : (1 << $clog2(NumGroups));
  localparam int unsigned PadSrcs = NumGroups * GroupSize;

  `IDSCP_STATIC_ASSERT(g_srcs_check, (NumSrcs >= 1) && (NumSrcs <= (1 << SrcIdW)),
                       "idscp_intc_search: NumSrcs out of range")

  // Candidate priorities, 0 for a source that is not a candidate (priority 0 never wins).
  logic [PadSrcs-1:0][PrioW-1:0] cand_prio;

  always_comb begin : p_candidates
    cand_prio = '0;
    for (int unsigned s = 0; s < NumSrcs; s++) begin
      if (eligible_i[s] && enable_i[s] && (prio_i[s] > threshold_i)) begin
        cand_prio[s] = prio_i[s];
      end
    end
  end

  // Stage 1: one comparator tree per group.
  logic [RootLeaves-1:0][ PrioW-1:0] grp_prio_q;
  logic [RootLeaves-1:0][SrcIdW-1:0] grp_id_q;

  for (genvar g = 0; g < NumGroups; g++) begin : gen_group
    logic [GroupSize-1:0][SrcIdW-1:0] leaf_id;
    logic [PrioW-1:0] grp_prio;
    logic [SrcIdW-1:0] grp_id;

    for (genvar i = 0; i < GroupSize; i++) begin : gen_leaf
      assign leaf_id[i] = SrcIdW'(g * GroupSize + i);
    end

    idscp_intc_max_tree #(
        .Leaves(GroupSize),
        .PrioW (PrioW),
        .IdxW  (SrcIdW)
    ) u_tree (
        .prio_i(cand_prio[g*GroupSize+:GroupSize]),
        .idx_i (leaf_id),
        .prio_o(grp_prio),
        .idx_o (grp_id)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin : p_grp_q
      if (!rst_ni) begin
        grp_prio_q[g] <= '0;
        grp_id_q[g]   <= '0;
      end else begin
        grp_prio_q[g] <= grp_prio;
        grp_id_q[g]   <= grp_id;
      end
    end
  end

  // Unused root leaves (group count not a power of two) never win.
  for (genvar g = NumGroups; g < RootLeaves; g++) begin : gen_pad_group
    assign grp_prio_q[g] = '0;
    assign grp_id_q[g]   = '0;
  end

  // Stage 2: reduce the groups; the lower group wins on equal priority (lower source index).
  logic [ PrioW-1:0] root_prio;
  logic [SrcIdW-1:0] root_id;
  logic              valid_q;
  logic [SrcIdW-1:0] id_q;

  idscp_intc_max_tree #(
      .Leaves(RootLeaves),
      .PrioW (PrioW),
      .IdxW  (SrcIdW)
  ) u_root (
      .prio_i(grp_prio_q),
      .idx_i (grp_id_q),
      .prio_o(root_prio),
      .idx_o (root_id)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_result_q
    if (!rst_ni) begin
      valid_q <= 1'b0;
      id_q    <= '0;
    end else begin
      valid_q <= (root_prio != '0);
      id_q    <= root_id;
    end
  end

  assign valid_o = valid_q;
  assign id_o    = id_q;

  `IDSCP_ASSERT_KNOWN(a_valid_known, valid_o, clk_i, rst_ni)
  `IDSCP_ASSERT(a_id_in_range, valid_o |-> (int'(id_o) < int'(NumSrcs)), clk_i, rst_ni)
  // A valid result comes from a cycle that had a candidate, and every candidate of that cycle
  // makes the result valid.
  logic cand_any;
  assign cand_any = (cand_prio != '0);
  `IDSCP_ASSERT(a_result_candidate, valid_o == $past(cand_any, 2), clk_i, rst_ni)

endmodule
