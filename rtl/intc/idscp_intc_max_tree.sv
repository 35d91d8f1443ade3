// idscp_intc_max_tree: balanced comparator tree that selects the highest priority of its leaves.
// Function: prio_o and idx_o are the priority and index of the leaf with the highest priority;
// on equal priorities the lower leaf (lower index) wins. A leaf of priority 0 never wins over a
// non-zero one; with every leaf at 0 the result is leaf 0 with priority 0.
// Depth: log2(Leaves) levels of one PrioW-bit compare and a multiplexer each.
// Latency: purely combinational, no state.
`include "idscp_assert.svh"

module idscp_intc_max_tree #(
    parameter int unsigned Leaves = 8,
    parameter int unsigned PrioW  = 3,
    parameter int unsigned IdxW   = 6
) (
    // Leaves, lowest index first
    input  logic [Leaves-1:0][PrioW-1:0] prio_i,
    input  logic [Leaves-1:0][ IdxW-1:0] idx_i,
    // Winner
    output logic [ PrioW-1:0]            prio_o,
    output logic [  IdxW-1:0]            idx_o
);

  `IDSCP_STATIC_ASSERT(g_leaves_check, (Leaves >= 1) && ((Leaves & (Leaves - 1)) == 0),
                       "idscp_intc_max_tree: Leaves must be a power of two")

  // Heap layout: node 1 is the root, node n has children 2n (lower indices) and 2n + 1; the
  // leaves are nodes Leaves .. 2 * Leaves - 1 in index order.
  logic [2*Leaves-1:1][PrioW-1:0] node_prio;
  logic [2*Leaves-1:1][ IdxW-1:0] node_idx;

  always_comb begin : p_tree
    for (int unsigned i = 0; i < Leaves; i++) begin
      node_prio[Leaves+i] = prio_i[i];
      node_idx[Leaves+i]  = idx_i[i];
    end
    for (int unsigned n = Leaves - 1; n >= 1; n--) begin
      // The upper child wins only with a strictly higher priority.
      if (node_prio[2*n+1] > node_prio[2*n]) begin
        node_prio[n] = node_prio[2*n+1];
        node_idx[n]  = node_idx[2*n+1];
      end else begin
        node_prio[n] = node_prio[2*n];
        node_idx[n]  = node_idx[2*n];
      end
    end
  end

  assign prio_o = node_prio[1];
  assign idx_o  = node_idx[1];

`ifndef SYNTHESIS
  function automatic bit is_leaf(logic [PrioW-1:0] prio, logic [IdxW-1:0] idx);
    bit found;
    found = 1'b0;
    for (int unsigned i = 0; i < Leaves; i++) begin
      found |= (prio_i[i] == prio) && (idx_i[i] == idx);
    end
    return found;
  endfunction

`endif

  // The winner has the highest priority, and it is one of the leaves.
  for (genvar i = 0; i < Leaves; i++) begin : g_winner_highest
    `IDSCP_ASSERT_FINAL(WinnerHighest, prio_i[i] <= prio_o, "a leaf has a higher priority")
  end
  `IDSCP_ASSERT_FINAL(WinnerIsLeaf, is_leaf(prio_o, idx_o), "the winner is not one of the leaves")

endmodule
