// idscp_intc_gateway: synchronizers and gateways of the external interrupt sources.
// Function: each source is synchronized (idscp_sync, two flops) and passes a gateway. Level
// source: pending while the input is high and the source is not in service. Edge source: a rising
// edge sets pending, a claim clears it; an edge during service sets pending, but the source is
// eligible (pending and not in service) only after its complete. A claim makes the source in
// service with its owner target; a complete by the owner ends the service.
// Latency: input stable before the edge ending cycle c, pending in cycle c + 3. Claim and
// complete in cycle c change the state from cycle c + 1. No handshake.
`include "idscp_assert.svh"

module idscp_intc_gateway #(
    parameter int unsigned NumSrcs = 64
) (
    // Clock and reset
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // Asynchronous source inputs and their trigger mode (1 = rising edge)
    input  logic [               NumSrcs-1:0] irq_i,
    input  logic [               NumSrcs-1:0] edge_i,
    // Claim: source claim_src_i taken by target claim_tgt_i
    input  logic                              claim_valid_i,
    input  logic [idscp_intc_pkg::SrcIdW-1:0] claim_src_i,
    input  logic [  idscp_intc_pkg::TgtW-1:0] claim_tgt_i,
    // Complete: target complete_tgt_i ends the service of complete_src_i
    input  logic                              complete_valid_i,
    input  logic [idscp_intc_pkg::SrcIdW-1:0] complete_src_i,
    input  logic [  idscp_intc_pkg::TgtW-1:0] complete_tgt_i,
    // Source state
    output logic [               NumSrcs-1:0] pending_o,
    output logic [               NumSrcs-1:0] eligible_o
);

  import idscp_intc_pkg::*;

  `IDSCP_STATIC_ASSERT(g_srcs_check, (NumSrcs >= 1) && (NumSrcs <= (1 << SrcIdW)),
                       "idscp_intc_gateway: NumSrcs out of range")

  logic [NumSrcs-1:0] irq_sync;
  logic [NumSrcs-1:0] prev_q;
  logic [NumSrcs-1:0] pending_d;
  logic [NumSrcs-1:0] pending_q;
  logic [NumSrcs-1:0] in_service_d;
  logic [NumSrcs-1:0] in_service_q;
  logic [NumSrcs-1:0][TgtW-1:0] owner_q;
  logic [NumSrcs-1:0] claim_hit;
  logic [NumSrcs-1:0] complete_hit;

  idscp_sync #(
      .Width     (NumSrcs),
      .ResetValue('0)
  ) u_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (irq_i),
      .q_o   (irq_sync)
  );

  // One-hot claim and complete decode.
  always_comb begin : p_hit
    for (int unsigned s = 0; s < NumSrcs; s++) begin
      claim_hit[s] = claim_valid_i && (claim_src_i == SrcIdW'(s));
      complete_hit[s] = complete_valid_i && (complete_src_i == SrcIdW'(s)) && in_service_q[s]
                        && (owner_q[s] == complete_tgt_i);
    end
  end

  always_comb begin : p_in_service
    in_service_d = (in_service_q & ~complete_hit) | claim_hit;
  end

  // Level: follows the input, masked while in service (next-cycle value). Edge: set by a rising
  // edge, cleared by a claim; an edge in the claim cycle keeps it set.
  always_comb begin : p_pending
    for (int unsigned s = 0; s < NumSrcs; s++) begin
      if (edge_i[s]) begin
        pending_d[s] = (pending_q[s] && !claim_hit[s]) || (irq_sync[s] && !prev_q[s]);
      end else begin
        pending_d[s] = irq_sync[s] && !in_service_d[s];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_state_q
    if (!rst_ni) begin
      prev_q <= '0;
      pending_q <= '0;
      in_service_q <= '0;
    end else begin
      prev_q <= irq_sync;
      pending_q <= pending_d;
      in_service_q <= in_service_d;
    end
  end

  for (genvar s = 0; s < NumSrcs; s++) begin : gen_owner
    always_ff @(posedge clk_i or negedge rst_ni) begin : p_owner_q
      if (!rst_ni) begin
        owner_q[s] <= '0;
      end else if (claim_hit[s]) begin
        owner_q[s] <= claim_tgt_i;
      end
    end
  end

  assign pending_o  = pending_q;
  assign eligible_o = pending_q & ~in_service_q;

  `IDSCP_ASSERT_ONEHOT0(a_claim_onehot, claim_hit, clk_i, rst_ni)
  `IDSCP_ASSERT_ONEHOT0(a_complete_onehot, complete_hit, clk_i, rst_ni)
  // A claim takes only an eligible source, never one in service.
  `IDSCP_ASSERT(a_claim_eligible, (claim_hit & ~eligible_o) == '0, clk_i, rst_ni)
  `IDSCP_ASSERT(a_claim_in_range, claim_valid_i |-> (int'(claim_src_i) < int'(NumSrcs)), clk_i,
                rst_ni)
  `IDSCP_ASSERT(a_level_not_in_service, (pending_q & ~edge_i & in_service_q) == '0 || $changed
                (edge_i), clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(a_pending_known, pending_o, clk_i, rst_ni)

endmodule
