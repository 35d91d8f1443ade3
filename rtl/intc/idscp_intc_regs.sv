// idscp_intc_regs: INTC register block: priorities, trigger modes, targets, claim and BUSERR.
// Function: decodes addr[11:2] of the INTC block, holds PRIO, EDGE, T_ENABLE and T_THRESHOLD,
// reads PENDING, runs claim and complete, and latches the store bus-error pulses (BUSERR, W1C).
// A claim read accepted in cycle c uses the search result of cycle c + 2 (the result for the
// state of cycle c), re-checks in cycle c + 2 that this source is still a candidate of the
// target, commits it and answers in cycle c + 3; ready is low in cycles c + 1 and c + 2. A claim
// read by the debug system bus (RB_MST_DBG) runs the same way and returns the same value but
// commits nothing (no read side effect for the debugger).
// Every register is an idscp_tmr_reg; err_o is high in a cycle in which the copies of one of them
// differ.
// Latency: every other request is answered one cycle after it is accepted.
// Handshakes: valid/ready request, valid-only response.
`include "idscp_assert.svh"

module idscp_intc_regs #(
    parameter int unsigned NumSrcs = 64,
    parameter int unsigned NumTgts = 5
) (
    // Clock and reset
    input logic clk_i,
    input logic rst_ni,
    // Register bus (INTC block)
    input logic rb_req_valid_i,
    output logic rb_req_ready_o,
    input idscp_pkg::rb_req_t rb_req_i,
    output logic rb_rsp_valid_o,
    output idscp_pkg::rb_rsp_t rb_rsp_o,
    // Store bus-error pulses and latched interrupts (index hart id, 0 the control core)
    input logic [NumTgts-1:0] bus_err_i,
    output logic [NumTgts-1:0] bus_err_irq_o,
    // Source configuration and state
    output logic [NumSrcs-1:0][idscp_intc_pkg::PrioW-1:0] prio_o,
    output logic [NumSrcs-1:0] edge_o,
    input logic [NumSrcs-1:0] pending_i,
    input logic [NumSrcs-1:0] eligible_i,
    // Target configuration and search results (index target = hart id)
    output logic [NumTgts-1:0][NumSrcs-1:0] enable_o,
    output logic [NumTgts-1:0][idscp_intc_pkg::PrioW-1:0] threshold_o,
    input logic [NumTgts-1:0] best_valid_i,
    input logic [NumTgts-1:0][idscp_intc_pkg::SrcIdW-1:0] best_id_i,
    // Claim and complete commands to the gateways
    output logic claim_valid_o,
    output logic [idscp_intc_pkg::SrcIdW-1:0] claim_src_o,
    output logic [idscp_intc_pkg::TgtW-1:0] claim_tgt_o,
    output logic complete_valid_o,
    output logic [idscp_intc_pkg::SrcIdW-1:0] complete_src_o,
    output logic [idscp_intc_pkg::TgtW-1:0] complete_tgt_o,
    // Voter disagreement of a register of this module in this cycle
    output logic err_o
);

  import idscp_pkg::*;
  import idscp_regmap_pkg::*;
  import idscp_intc_pkg::*;

  localparam int unsigned MaxSrcs = 1 << SrcIdW;
  localparam int unsigned NumCmp = NumTgts - 1;

  `IDSCP_STATIC_ASSERT(
      g_param_check,
      (NumSrcs >= 1) && (NumSrcs <= MaxSrcs) && (NumTgts >= 2) && (NumTgts <= MaxTgts),
      "idscp_intc_regs: parameters out of range")

  typedef logic [PrioW-1:0] prio_t;

  function automatic word_t apply_strb(word_t old_value, word_t new_value, logic [3:0] strb);
    word_t result;
    for (int b = 0; b < 4; b++) begin
      result[8*b+:8] = strb[b] ? new_value[8*b+:8] : old_value[8*b+:8];
    end
    return result;
  endfunction

  // Voter flags of the registers outside the per-target blocks.
  typedef enum int unsigned {
    ErrPrio,
    ErrEdge,
    ErrBuserr,
    ErrClaimP1,
    ErrClaimP2,
    ErrClaimTgt,
    ErrClaimDbg,
    ErrRspValid,
    ErrRsp,
    NumErr
  } err_idx_e;

  logic [NumErr-1:0] err;
  logic [NumTgts-1:0] err_enable;
  logic [NumTgts-1:0] err_thr;

  // ------------------------------- registers -----------------------------------------------
  prio_t [NumSrcs-1:0] prio_d;
  prio_t [NumSrcs-1:0] prio_q;
  logic [NumSrcs-1:0] edge_d;
  logic [NumSrcs-1:0] edge_q;
  logic [NumTgts-1:0][NumSrcs-1:0] enable_d;
  logic [NumTgts-1:0][NumSrcs-1:0] enable_q;
  prio_t [NumTgts-1:0] thr_d;
  prio_t [NumTgts-1:0] thr_q;
  logic [NumCmp:0] buserr_d;
  logic [NumCmp:0] buserr_q;
  logic prio_wr;
  logic edge_wr;
  logic [NumTgts-1:0] enable_wr;
  logic [NumTgts-1:0] thr_wr;
  logic claim_p1_q;
  logic claim_p2_q;
  logic [TgtW-1:0] claim_tgt_q;
  logic claim_dbg_q;  // the claim in flight is a debug read: no commit
  logic rsp_valid_d;
  logic rsp_valid_q;
  rb_rsp_t rsp_d;
  rb_rsp_t rsp_q;

  // Source vectors padded to the register layout (64 sources); absent sources read 0.
  logic [MaxSrcs-1:0] pending_pad;
  logic [MaxSrcs-1:0] edge_pad;
  logic [MaxSrcs-1:0] eligible_pad;
  prio_t [MaxSrcs-1:0] prio_pad;
  logic [NumTgts-1:0][MaxSrcs-1:0] enable_pad;

  always_comb begin : p_pad
    pending_pad = '0;
    edge_pad = '0;
    eligible_pad = '0;
    prio_pad = '0;
    enable_pad = '0;
    pending_pad[NumSrcs-1:0] = pending_i;
    edge_pad[NumSrcs-1:0] = edge_q;
    eligible_pad[NumSrcs-1:0] = eligible_i;
    prio_pad[NumSrcs-1:0] = prio_q;
    for (int unsigned t = 0; t < NumTgts; t++) begin
      enable_pad[t][NumSrcs-1:0] = enable_q[t];
    end
  end

  // ------------------------------- decode --------------------------------------------------
  logic [RegBlockBits-1:0] reg_offset;
  logic accept;
  logic wr_en;
  logic rd_en;
  logic is_cmp;
  logic is_dbg;
  logic prio_sel;
  logic pending_sel;
  logic edge_sel;
  logic buserr_sel;
  logic tgt_area;
  logic tgt_reg_valid;
  logic tgt_sel;
  logic [SrcIdW-1:0] prio_idx;
  logic word_idx;
  logic [TgtW-1:0] tgt_idx;
  logic [TgtRegBits-1:0] tgt_reg;
  logic offset_valid;
  logic claim_start;

  assign rb_req_ready_o = !(claim_p1_q || claim_p2_q);
  assign accept = rb_req_valid_i && rb_req_ready_o;
  // Word offset: addr[1:0] of a byte or halfword access only positions the strobes.
  assign reg_offset = {rb_req_i.addr[RegBlockBits-1:2], 2'b00};
  assign wr_en = accept && rb_req_i.write;
  assign rd_en = accept && !rb_req_i.write;
  assign is_cmp = (rb_req_i.master == RB_MST_CMP);
  assign is_dbg = (rb_req_i.master == RB_MST_DBG);

  assign prio_sel = (reg_offset[RegBlockBits-1:SrcIdW+2] == INTC_PRIO[RegBlockBits-1:SrcIdW+2]);
  assign prio_idx = reg_offset[SrcIdW+1:2];
  assign pending_sel = (reg_offset[RegBlockBits-1:3] == INTC_PENDING[RegBlockBits-1:3]);
  assign edge_sel = (reg_offset[RegBlockBits-1:3] == INTC_EDGE[RegBlockBits-1:3]);
  assign word_idx = reg_offset[2];
  assign buserr_sel = (reg_offset == INTC_BUSERR);
  assign tgt_area = (reg_offset[RegBlockBits-1:8] == TgtAreaPage);
  assign tgt_idx = reg_offset[TgtRegBits+TgtW-1:TgtRegBits];
  assign tgt_reg = reg_offset[TgtRegBits-1:0];
  assign tgt_reg_valid = (tgt_reg == INTC_T_ENABLE_LO[TgtRegBits-1:0])
                         || (tgt_reg == INTC_T_ENABLE_HI[TgtRegBits-1:0])
                         || (tgt_reg == INTC_T_THRESHOLD[TgtRegBits-1:0])
                         || (tgt_reg == INTC_T_CLAIM[TgtRegBits-1:0]);
  // A compute hart reaches only its own target block.
  assign tgt_sel = tgt_area && tgt_reg_valid && (int'(tgt_idx) < int'(NumTgts))
                   && (!is_cmp || (rb_req_i.hart == tgt_idx));
  assign offset_valid = prio_sel || pending_sel || edge_sel || buserr_sel || tgt_sel;
  assign claim_start = rd_en && tgt_sel && (tgt_reg == INTC_T_CLAIM[TgtRegBits-1:0]);

  logic unused_req_fields;
  assign unused_req_fields = ^{rb_req_i.addr[AddrW-1:RegBlockBits], rb_req_i.addr[1:0]};

  // ------------------------------- source configuration ------------------------------------
  // PRIO and EDGE are read only for the compute harts.
  assign prio_wr = wr_en && prio_sel && !is_cmp && rb_req_i.strb[0];
  assign edge_wr = wr_en && edge_sel && !is_cmp;

  always_comb begin : p_prio
    prio_d = prio_q;
    if (prio_wr) begin
      for (int unsigned s = 0; s < NumSrcs; s++) begin
        if (prio_idx == SrcIdW'(s)) begin
          prio_d[s] = rb_req_i.wdata[PrioW-1:0];
        end
      end
    end
  end

  always_comb begin : p_edge
    word_t merged;
    logic [MaxSrcs-1:0] edge_next;
    edge_next = edge_pad;
    merged = apply_strb(edge_pad[WordBits*word_idx+:WordBits], rb_req_i.wdata, rb_req_i.strb);
    if (edge_wr) begin
      edge_next[WordBits*word_idx+:WordBits] = merged;
    end
    edge_d = edge_next[NumSrcs-1:0];
  end

  // ------------------------------- target configuration ------------------------------------
  for (genvar t = 0; t < NumTgts; t++) begin : gen_tgt
    logic tgt_hit;
    assign tgt_hit = wr_en && tgt_sel && (tgt_idx == TgtW'(t));
    assign enable_wr[t] = tgt_hit && ((tgt_reg == INTC_T_ENABLE_LO[TgtRegBits-1:0])
                                      || (tgt_reg == INTC_T_ENABLE_HI[TgtRegBits-1:0]));
    assign thr_wr[t] = tgt_hit && (tgt_reg == INTC_T_THRESHOLD[TgtRegBits-1:0]) && rb_req_i.strb[0];

    always_comb begin : p_enable
      logic [MaxSrcs-1:0] enable_next;
      enable_next = enable_pad[t];
      if (tgt_hit && tgt_reg == INTC_T_ENABLE_LO[TgtRegBits-1:0]) begin
        enable_next[0+:WordBits] =
            apply_strb(enable_pad[t][0+:WordBits], rb_req_i.wdata, rb_req_i.strb);
      end
      if (tgt_hit && tgt_reg == INTC_T_ENABLE_HI[TgtRegBits-1:0]) begin
        enable_next[WordBits+:WordBits] =
            apply_strb(enable_pad[t][WordBits+:WordBits], rb_req_i.wdata, rb_req_i.strb);
      end
      enable_d[t] = enable_next[NumSrcs-1:0];
    end

    always_comb begin : p_thr
      thr_d[t] = thr_q[t];
      if (thr_wr[t]) begin
        thr_d[t] = rb_req_i.wdata[PrioW-1:0];
      end
    end

    idscp_tmr_reg #(
        .Width(NumSrcs)
    ) u_enable_q (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (enable_wr[t]),
        .d_i   (enable_d[t]),
        .q_o   (enable_q[t]),
        .err_o (err_enable[t])
    );

    idscp_tmr_reg #(
        .Width(PrioW)
    ) u_thr_q (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (thr_wr[t]),
        .d_i   (thr_d[t]),
        .q_o   (thr_q[t]),
        .err_o (err_thr[t])
    );
  end

  // ------------------------------- complete ------------------------------------------------
  // A complete acts on any write, whatever the strobes; the gateway ignores it unless the
  // source is in service with this target as owner.
  assign complete_valid_o = wr_en && tgt_sel && (tgt_reg == INTC_T_CLAIM[TgtRegBits-1:0]);
  assign complete_src_o   = rb_req_i.wdata[SrcIdW-1:0];
  assign complete_tgt_o   = tgt_idx;

  // ------------------------------- claim ---------------------------------------------------
  // No other request is taken while a claim is in flight, so the result of cycle c + 2 already
  // reflects every earlier claim, complete and configuration write. The re-check covers sources
  // that stopped being candidates in cycles c + 1 and c + 2 (a level input that fell).
  logic [SrcIdW-1:0] commit_id;
  logic commit_found;
  logic commit_ok;
  logic commit_take;

  assign commit_id = best_id_i[claim_tgt_q];
  assign commit_found = best_valid_i[claim_tgt_q];
  assign commit_ok = claim_p2_q && commit_found && eligible_pad[commit_id]
                     && enable_pad[claim_tgt_q][commit_id]
                     && (prio_pad[commit_id] > thr_q[claim_tgt_q]);

  // A debug claim read answers like a claim (commit_ok) but changes no source state.
  assign commit_take = commit_ok && !claim_dbg_q;

  assign claim_valid_o = commit_take;
  assign claim_src_o = commit_id;
  assign claim_tgt_o = claim_tgt_q;

  // ------------------------------- store bus errors ----------------------------------------
  // A compute hart clears only its own bit (never bit 0, the control core's); any other master
  // clears every bit written 1. A pulse in the cycle of the clear keeps the bit.
  always_comb begin : p_buserr
    logic [HartBits-1:0] clear_mask;
    clear_mask = '0;
    if (wr_en && buserr_sel && rb_req_i.strb[0]) begin
      clear_mask = rb_req_i.wdata[HartBits-1:0];
      if (is_cmp) begin
        clear_mask &= HartBits'(1) << rb_req_i.hart;
      end
    end
    buserr_d = (buserr_q & ~clear_mask[NumCmp:0]) | bus_err_i;
  end

  assign bus_err_irq_o = buserr_q;

  // ------------------------------- read data and response ----------------------------------
  always_comb begin : p_read
    rsp_d = '0;
    if (claim_p2_q) begin
      if (commit_ok) begin
        rsp_d.rdata[ClaimValidBit] = 1'b1;
        rsp_d.rdata[SrcIdW-1:0] = commit_id;
      end
    end else if (rd_en && offset_valid) begin
      if (prio_sel) begin
        rsp_d.rdata[PrioW-1:0] = prio_pad[prio_idx];
      end else if (pending_sel) begin
        rsp_d.rdata = pending_pad[WordBits*word_idx+:WordBits];
      end else if (edge_sel) begin
        rsp_d.rdata = edge_pad[WordBits*word_idx+:WordBits];
      end else if (buserr_sel) begin
        rsp_d.rdata[NumCmp:0] = buserr_q;
      end else if (tgt_reg == INTC_T_ENABLE_LO[TgtRegBits-1:0]) begin
        rsp_d.rdata = enable_pad[tgt_idx][0+:WordBits];
      end else if (tgt_reg == INTC_T_ENABLE_HI[TgtRegBits-1:0]) begin
        rsp_d.rdata = enable_pad[tgt_idx][WordBits+:WordBits];
      end else if (tgt_reg == INTC_T_THRESHOLD[TgtRegBits-1:0]) begin
        rsp_d.rdata[PrioW-1:0] = thr_q[tgt_idx];
      end
    end
    rsp_d.error = accept && !offset_valid;
  end

  assign rsp_valid_d = (accept && !claim_start) || claim_p2_q;

  // ------------------------------- registers (triplicated) --------------------------------
  idscp_tmr_reg #(
      .Width(NumSrcs * PrioW)
  ) u_prio_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (prio_wr),
      .d_i   (prio_d),
      .q_o   (prio_q),
      .err_o (err[ErrPrio])
  );

  idscp_tmr_reg #(
      .Width(NumSrcs)
  ) u_edge_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (edge_wr),
      .d_i   (edge_d),
      .q_o   (edge_q),
      .err_o (err[ErrEdge])
  );

  idscp_tmr_reg #(
      .Width(NumCmp + 1)
  ) u_buserr_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (buserr_d),
      .q_o   (buserr_q),
      .err_o (err[ErrBuserr])
  );

  // Claim in flight: accepted (stage 1), commit cycle (stage 2), its target and debug flag.
  idscp_tmr_reg #(
      .Width(1)
  ) u_claim_p1_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (claim_start),
      .q_o   (claim_p1_q),
      .err_o (err[ErrClaimP1])
  );

  idscp_tmr_reg #(
      .Width(1)
  ) u_claim_p2_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (claim_p1_q),
      .q_o   (claim_p2_q),
      .err_o (err[ErrClaimP2])
  );

  idscp_tmr_reg #(
      .Width(TgtW)
  ) u_claim_tgt_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (claim_start),
      .d_i   (tgt_idx),
      .q_o   (claim_tgt_q),
      .err_o (err[ErrClaimTgt])
  );

  idscp_tmr_reg #(
      .Width(1)
  ) u_claim_dbg_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (claim_start),
      .d_i   (is_dbg),
      .q_o   (claim_dbg_q),
      .err_o (err[ErrClaimDbg])
  );

  // Response registers.
  idscp_tmr_reg #(
      .Width(1)
  ) u_rsp_valid_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (rsp_valid_d),
      .q_o   (rsp_valid_q),
      .err_o (err[ErrRspValid])
  );

  idscp_tmr_reg #(
      .Width($bits(rb_rsp_t))
  ) u_rsp_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (rsp_d),
      .q_o   (rsp_q),
      .err_o (err[ErrRsp])
  );

  assign err_o = (|err) || (|err_enable) || (|err_thr);

  assign prio_o = prio_q;
  assign edge_o = edge_q;
  assign enable_o = enable_q;
  assign threshold_o = thr_q;
  assign rb_rsp_valid_o = rsp_valid_q;
  assign rb_rsp_o = rsp_q;

  // ------------------------------- assertions ----------------------------------------------
  `IDSCP_ASSERT_HANDSHAKE(a_req_handshake, rb_req_valid_i, rb_req_ready_o, rb_req_i, clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(a_rsp_valid_known, rb_rsp_valid_o, clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(a_ready_known, rb_req_ready_o, clk_i, rst_ni)
  // A claim answers exactly three cycles after it was accepted, and nothing else is taken or
  // answered in between.
  `IDSCP_ASSERT(a_claim_rsp, claim_start |=> !rb_req_ready_o ##1 !rb_req_ready_o ##1 rb_rsp_valid_o,
                clk_i, rst_ni)
  `IDSCP_ASSERT(a_claim_pipe_onehot, $onehot0({claim_p1_q, claim_p2_q}), clk_i, rst_ni)
  `IDSCP_ASSERT_IMPLY(a_claim_commit, claim_valid_o, claim_p2_q, clk_i, rst_ni)
  `IDSCP_ASSERT_IMPLY(a_dbg_claim_no_commit, claim_p2_q && claim_dbg_q, !claim_valid_o, clk_i,
                      rst_ni)
  `IDSCP_ASSERT_IMPLY(a_claim_commits, claim_p2_q && !claim_dbg_q && commit_ok, claim_valid_o,
                      clk_i, rst_ni)
  `IDSCP_ASSERT_IMPLY(a_no_complete_in_claim, complete_valid_o, !claim_p1_q && !claim_p2_q, clk_i,
                      rst_ni)

  // Every accepted request gets exactly one response, in order: a response follows an accepted
  // request one cycle later (a claim three cycles later), and nothing else is answered.
  `IDSCP_ASSERT(a_rsp_one_cycle, (accept && !claim_start) |=> rb_rsp_valid_o, clk_i, rst_ni)
  `IDSCP_ASSERT(a_rsp_after_req, rb_rsp_valid_o |-> ($past(accept && !claim_start) || $past
                                 (claim_start, 3)), clk_i, rst_ni)

endmodule
