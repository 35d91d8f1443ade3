// idscp_intc_gateway: synchronizers, input filters and gateways of the external interrupt sources.
// Function: each source is synchronized (idscp_sync, two flops, single) and filtered: the
// filtered level is the majority of the last three synchronized samples, so one wrong sample
// (an upset of a synchronizer stage) never changes it, and a level held for two samples is taken.
// Level source: pending while the filtered input is high and the source is not in service. Edge
// source: a rising edge of the filtered input sets pending, a claim clears it; an edge during
// service sets pending, but the source is eligible (pending and not in service) only after its
// complete. A claim makes the source in service with its owner target; a complete by the owner
// ends the service. Every flop after the synchronizer is an idscp_tmr_reg; err_o is high in a
// cycle in which the copies of one of them differ.
// Latency: input stable before the edge ending cycle c, pending in cycle c + 4. Claim and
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
    output logic [               NumSrcs-1:0] eligible_o,
    // Voter disagreement of a register of this module in this cycle
    output logic                              err_o
);

  import idscp_intc_pkg::*;

  `IDSCP_STATIC_ASSERT(g_srcs_check, (NumSrcs >= 1) && (NumSrcs <= (1 << SrcIdW)),
                       "idscp_intc_gateway: NumSrcs out of range")

  typedef enum int unsigned {
    ErrSample1,
    ErrSample2,
    ErrLevel,
    ErrPending,
    ErrInService,
    ErrOwner,
    NumErr
  } err_idx_e;

  logic [NumSrcs-1:0] irq_sync;
  logic [NumSrcs-1:0] sample1_q;
  logic [NumSrcs-1:0] sample2_q;
  logic [NumSrcs-1:0] irq_filt;
  logic [NumSrcs-1:0] level_q;
  logic [NumSrcs-1:0] pending_d;
  logic [NumSrcs-1:0] pending_q;
  logic [NumSrcs-1:0] in_service_d;
  logic [NumSrcs-1:0] in_service_q;
  logic [NumSrcs-1:0][TgtW-1:0] owner_d;
  logic [NumSrcs-1:0][TgtW-1:0] owner_q;
  logic [NumSrcs-1:0] claim_hit;
  logic [NumSrcs-1:0] complete_hit;
  logic [NumErr-1:0] err;

  // The synchronizer stays single (three chains would resolve a changing input in different
  // cycles). The filter below makes an upset of one of its stages harmless.
  idscp_sync #(
      .Width     (NumSrcs),
      .ResetValue('0)
  ) u_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (irq_i),
      .q_o   (irq_sync)
  );

  // ------------------------------- input filter --------------------------------------------
  // The two previous synchronized samples. An upset of a synchronizer stage corrupts one sample
  // of irq_sync, so at most one of the three samples of the vote is wrong.
  idscp_tmr_reg #(
      .Width(NumSrcs)
  ) u_sample1_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (irq_sync),
      .q_o   (sample1_q),
      .err_o (err[ErrSample1])
  );

  idscp_tmr_reg #(
      .Width(NumSrcs)
  ) u_sample2_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (sample1_q),
      .q_o   (sample2_q),
      .err_o (err[ErrSample2])
  );

  // Filtered input: majority of the last three samples.
  assign irq_filt = (irq_sync & sample1_q) | (irq_sync & sample2_q) | (sample1_q & sample2_q);

  // Previous filtered value (edge detection).
  idscp_tmr_reg #(
      .Width(NumSrcs)
  ) u_level_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (irq_filt),
      .q_o   (level_q),
      .err_o (err[ErrLevel])
  );

  // ------------------------------- gateway -------------------------------------------------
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

  // Level: follows the filtered input, masked while in service (next-cycle value). Edge: set by
  // a rising edge of the filtered input, cleared by a claim; an edge in the claim cycle keeps it
  // set.
  always_comb begin : p_pending
    for (int unsigned s = 0; s < NumSrcs; s++) begin
      if (edge_i[s]) begin
        pending_d[s] = (pending_q[s] && !claim_hit[s]) || (irq_filt[s] && !level_q[s]);
      end else begin
        pending_d[s] = irq_filt[s] && !in_service_d[s];
      end
    end
  end

  always_comb begin : p_owner
    owner_d = owner_q;
    for (int unsigned s = 0; s < NumSrcs; s++) begin
      if (claim_hit[s]) begin
        owner_d[s] = claim_tgt_i;
      end
    end
  end

  idscp_tmr_reg #(
      .Width(NumSrcs)
  ) u_pending_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (pending_d),
      .q_o   (pending_q),
      .err_o (err[ErrPending])
  );

  idscp_tmr_reg #(
      .Width(NumSrcs)
  ) u_in_service_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (in_service_d),
      .q_o   (in_service_q),
      .err_o (err[ErrInService])
  );

  // Owner target of every source, loaded by a claim.
  idscp_tmr_reg #(
      .Width(NumSrcs * TgtW)
  ) u_owner_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (claim_valid_i),
      .d_i   (owner_d),
      .q_o   (owner_q),
      .err_o (err[ErrOwner])
  );

  assign pending_o  = pending_q;
  assign eligible_o = pending_q & ~in_service_q;
  assign err_o      = |err;

  `IDSCP_ASSERT_ONEHOT0(a_claim_onehot, claim_hit, clk_i, rst_ni)
  `IDSCP_ASSERT_ONEHOT0(a_complete_onehot, complete_hit, clk_i, rst_ni)
  // A claim takes only an eligible source, never one in service.
  `IDSCP_ASSERT(a_claim_eligible, (claim_hit & ~eligible_o) == '0, clk_i, rst_ni)
  `IDSCP_ASSERT(a_claim_in_range, claim_valid_i |-> (int'(claim_src_i) < int'(NumSrcs)), clk_i,
                rst_ni)
  `IDSCP_ASSERT(a_level_not_in_service, (pending_q & ~edge_i & in_service_q) == '0 || $changed
                (edge_i), clk_i, rst_ni)
  // The filtered input changes only to the value of the newest sample.
  `IDSCP_ASSERT(a_filter_newest, ((irq_filt ^ level_q) & (irq_filt ^ irq_sync)) == '0, clk_i,
                rst_ni)
  `IDSCP_ASSERT_KNOWN(a_pending_known, pending_o, clk_i, rst_ni)

endmodule
