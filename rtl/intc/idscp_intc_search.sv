// idscp_intc_search: highest-priority search of one interrupt target.
// Function: a source is a candidate of the target when it is eligible, enabled for the target
// and its priority is above the target's threshold. Stage 1 reduces each group of GroupSize
// sources to its highest-priority candidate (registered); stage 2 reduces the groups
// (registered). valid_o is high when some candidate exists; id_o is the candidate of highest
// priority, lowest source index on ties. The stage registers are idscp_tmr_reg instances (a
// group result holds the index inside its group); err_o is high in a cycle in which the copies
// of one of them differ.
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
    output logic [idscp_intc_pkg::SrcIdW-1:0]                            id_o,
    // Voter disagreement of a stage register in this cycle
    output logic                                                         err_o
);

  import idscp_intc_pkg::*;

  localparam int unsigned NumGroups = (NumSrcs + GroupSize - 1) / GroupSize;
  localparam int unsigned RootLeaves = (NumGroups <= 1) ? 1 : (1 << $clog2(NumGroups));
  localparam int unsigned PadSrcs = NumGroups * GroupSize;
  // Index of a source inside its group, and of a group.
  localparam int unsigned LeafW = $clog2(GroupSize);
  localparam int unsigned GroupW = SrcIdW - LeafW;

  `IDSCP_STATIC_ASSERT(g_srcs_check, (NumSrcs >= 1) && (NumSrcs <= (1 << SrcIdW)),
                       "idscp_intc_search: NumSrcs out of range")
  `IDSCP_STATIC_ASSERT(g_group_check, (GroupSize >= 2) && ((GroupSize & (GroupSize - 1)) == 0),
                       "idscp_intc_search: GroupSize must be a power of two")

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

  // Stage 1: one comparator tree per group. The group number is constant: only the priority
  // and the index inside the group are registered.
  logic [RootLeaves-1:0][ PrioW-1:0] grp_prio_q;
  logic [RootLeaves-1:0][SrcIdW-1:0] grp_id_q;
  logic [ NumGroups-1:0]             grp_err;

  for (genvar g = 0; g < NumGroups; g++) begin : gen_group
    logic [GroupSize-1:0][LeafW-1:0] leaf_id;
    logic [PrioW-1:0] grp_prio;
    logic [LeafW-1:0] grp_leaf;
    logic [LeafW-1:0] grp_leaf_q;
    logic [1:0] err;

    for (genvar i = 0; i < GroupSize; i++) begin : gen_leaf
      assign leaf_id[i] = LeafW'(i);
    end

    idscp_intc_max_tree #(
        .Leaves(GroupSize),
        .PrioW (PrioW),
        .IdxW  (LeafW)
    ) u_tree (
        .prio_i(cand_prio[g*GroupSize+:GroupSize]),
        .idx_i (leaf_id),
        .prio_o(grp_prio),
        .idx_o (grp_leaf)
    );

    idscp_tmr_reg #(
        .Width(PrioW)
    ) u_grp_prio_q (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (1'b1),
        .d_i   (grp_prio),
        .q_o   (grp_prio_q[g]),
        .err_o (err[0])
    );

    idscp_tmr_reg #(
        .Width(LeafW)
    ) u_grp_leaf_q (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (1'b1),
        .d_i   (grp_leaf),
        .q_o   (grp_leaf_q),
        .err_o (err[1])
    );

    assign grp_id_q[g] = {GroupW'(g), grp_leaf_q};
    assign grp_err[g]  = |err;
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

  logic [1:0] result_err;

  idscp_tmr_reg #(
      .Width(1)
  ) u_valid_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (root_prio != '0),
      .q_o   (valid_q),
      .err_o (result_err[0])
  );

  idscp_tmr_reg #(
      .Width(SrcIdW)
  ) u_id_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (root_id),
      .q_o   (id_q),
      .err_o (result_err[1])
  );

  assign valid_o = valid_q;
  assign id_o    = id_q;
  assign err_o   = (|grp_err) || (|result_err);

  `IDSCP_ASSERT_KNOWN(a_valid_known, valid_o, clk_i, rst_ni)
  `IDSCP_ASSERT(a_id_in_range, valid_o |-> (int'(id_o) < int'(NumSrcs)), clk_i, rst_ni)
  // A valid result comes from a cycle that had a candidate, and every candidate of that cycle
  // makes the result valid.
  logic cand_any;
  assign cand_any = (cand_prio != '0);
  `IDSCP_ASSERT(a_result_candidate, valid_o == $past(cand_any, 2), clk_i, rst_ni)

endmodule
