// idscp_cc_wb_mem: data-access state machine of the control core's writeback stage.
// Function: after the first-cycle decision (idscp_cc_wb_check) of a load or store: a full-word
// TCM store is posted to the LSU store buffer and a register-segment store to the register-bus
// store buffer (both complete at once); an early load (read requested from decode) completes
// with the raw TCM word when it arrives in its first cycle, else waits for its response (RSP);
// any other access presents its request from flops (REQ), waits for the response (RSP) and
// completes or faults in the response cycle. WFI waits here (WFI state). FENCE and FENCE.I wait
// until every posted store is answered. A load completed with a raw word whose syndrome was
// non-zero is replayed in the next cycle: replay_o holds writeback, execute and decode, the
// corrected data (rep_data_o) or, for an uncorrectable word, the access fault (rep_trap_o) and
// the old value of rd (old_o, read at the raw completion) are given to writeback. Also here:
// the completion apart from a response (complete_o), and writeback's ready for the next
// instruction without the first-cycle decision (ready_o, the head of the completion chain).
// Latency: posted stores and raw-word loads complete in the first cycle; other accesses after
// request + response time; a replay takes one cycle after the completion.
// Handshakes: the LSU request is presented from the state flops until its grant.
`include "idscp_assert.svh"

module idscp_cc_wb_mem #(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // Instruction in writeback and its first-cycle decision
    input  logic                   exwb_valid_i,
    input  idscp_cc_pkg::exwb_t    exwb_i,
    input  logic                   halted_i,
    input  logic                   step_i,
    input  logic                   pre_ok_i,             // neither halt nor trap before it
    input  logic                   is_mem_i,
    input  idscp_cc_pkg::dport_e   port_sel_i,
    input  logic                   post_cand_i,
    input  logic                   post_rb_cand_i,
    input  logic                   irq_pending_i,        // an interrupt pending and enabled in mie
    input  logic                   irq_enabled_i,        // some interrupt enabled in mie
    input  logic                   halt_req_i,
    // State of the instruction in writeback
    output logic                   first_o,              // its first cycle (checks and decision)
    output logic                   idle_o,               // no access or WFI in progress
    output logic                   complete_o,           // completes now, apart from a response
    output logic                   raw_use_o,            // an early load's raw word is here (flops)
    output logic                   rsp_done_o,           // the access's response ends it now
    output logic                   ready_o,              // writeback takes the next instruction
    output logic                   rsp_trap_o,           // with an error
    // Replay of the raw-word load of the last cycle
    input  idscp_cc_pkg::ret_rec_t ret_i,                // its retire record
    input  idscp_pkg::word_t       rd_old_i,             // value of rd before it (debug read port)
    output logic                   replay_o,
    output logic                   rep_trap_o,
    output idscp_pkg::word_t       rep_data_o,
    output idscp_pkg::word_t       old_o,
    // LSU
    output logic                   lsu_req_valid_o,
    output logic                   lsu_rsp_wait_o,
    output idscp_cc_pkg::dport_e   lsu_port_o,
    output logic                   lsu_post_o,
    input  logic                   lsu_post_ready_i,
    output logic                   lsu_post_rb_o,
    output idscp_cc_pkg::dport_e   lsu_post_port_o,
    input  logic                   lsu_post_rb_ready_i,
    input  logic                   lsu_all_idle_i,
    output logic                   lsu_early_block_o,
    output logic                   early_allow_o,
    input  logic                   lsu_grant_i,
    input  logic                   lsu_rsp_valid_i,
    input  logic                   lsu_rsp_err_i,
    input  logic                   lsu_raw_own_i,
    input  logic                   lsu_raw_syn_i,
    output logic                   lsu_raw_take_o,
    input  idscp_pkg::dword_t      lsu_tcm_rdata_i,
    input  logic                   lsu_tcm_err_i,
    // Voter disagreement
    output logic                   tmr_err_o
);

  import idscp_pkg::*;
  import idscp_riscv_pkg::*;
  import idscp_cc_pkg::*;

  `IDSCP_STATIC_ASSERT(g_cfg_check, idscp_cfg_pkg::cfg_check(Cfg), "idscp_cc_wb_mem: illegal Cfg")

  typedef enum logic [1:0] {
    WB_IDLE = 2'd0,  // first cycle of the instruction in writeback
    WB_REQ  = 2'd1,  // data request presented
    WB_RSP  = 2'd2,  // waiting for the data response
    WB_WFI  = 2'd3   // WFI waiting for an interrupt
  } wb_state_e;

  wb_state_e state_d;
  wb_state_e state_q;
  logic [1:0] state_bits;
  logic [1:0] port_bits;
  dport_e port_d;
  dport_e port_q;
  logic spec_d;
  logic spec_q;
  logic syn_q;
  word_t old_q;
  logic [3:0] err;

  idscp_tmr_reg #(
      .Width(2),
      .ResetValue(WB_IDLE)
  ) u_state_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(state_d),
      .q_o(state_bits),
      .err_o(err[0])
  );
  assign state_q = wb_state_e'(state_bits);
  idscp_tmr_reg #(
      .Width(2)
  ) u_port_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(port_d),
      .q_o(port_bits),
      .err_o(err[1])
  );
  assign port_q = dport_e'(port_bits);

  // Raw-word completion: spec_q (the load of the last cycle completed with its raw TCM word),
  // syn_q (that word's syndrome was non-zero), old_q (the value rd had before it).
  idscp_tmr_reg #(
      .Width(2)
  ) u_spec_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i({spec_d, lsu_raw_syn_i}),
      .q_o({spec_q, syn_q}),
      .err_o(err[2])
  );
  idscp_tmr_reg #(
      .Width(XLen)
  ) u_old_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(spec_d),
      .d_i(rd_old_i),
      .q_o(old_q),
      .err_o(err[3])
  );

  assign tmr_err_o = |err;

  // ------------------------------------------------------------------------------------------
  // Replay of a load completed with its raw TCM word whose syndrome was non-zero: in the next
  // cycle writeback, execute and decode hold; the load's record and register get the corrected
  // word, or, for an uncorrectable word, the load takes its access fault: the record becomes
  // the trap's, rd gets its old value back and minstret its count. All from flops.
  // ------------------------------------------------------------------------------------------
  logic replay;
  logic rep_unsigned;

  assign replay = spec_q && syn_q;
  assign rep_unsigned = (ret_i.insn[1:0] == 2'b11) && ret_i.insn[14];
  assign replay_o = replay;
  assign rep_trap_o = replay && lsu_tcm_err_i;
  assign rep_data_o = load_align(
      lsu_tcm_rdata_i, ret_i.mem_addr[2:0], ret_i.mem_size, rep_unsigned
  );
  assign old_o = old_q;

  // ------------------------------------------------------------------------------------------
  // Completion terms of this cycle
  // ------------------------------------------------------------------------------------------
  logic first;
  logic go;  // first cycle, no halt or trap before the instruction
  logic raw_use;
  logic raw_spec;
  logic fence_wait;  // a FENCE or FENCE.I waits for posted stores
  logic rsp_expect;  // a data response arriving now is writeback's
  logic post;
  logic post_rb;
  logic is_fence;

  assign first = exwb_valid_i && (state_q == WB_IDLE) && !halted_i && !replay;
  assign go = first && pre_ok_i;
  // The raw word of an early load arrives in its first cycle when execute did not hold it: the
  // load completes with it (raw_use and the owner flop are flops; not while single-stepping, so
  // that a replay never follows a halt).
  assign raw_use = (state_q == WB_IDLE) && exwb_i.early && lsu_raw_own_i && !step_i;
  assign raw_spec = go && raw_use;
  assign spec_d = raw_spec;
  // An early load may receive its corrected response already in its first cycle.
  assign rsp_expect = (state_q == WB_RSP) || (go && exwb_i.early);
  assign rsp_done_o = lsu_rsp_valid_i && rsp_expect;
  // Writeback takes the next instruction: the completion terms without the first cycle's
  // decision (halt request, interrupt, PMP and trap checks; pre_ok_i). Where they differ,
  // writeback redirects, which kills execute (its advance is gated by the flush), so the
  // decision does not enter the completion chain into execute and decode.
  logic ready_first;
  logic rsp_ready;
  logic wfi_done;  // a waiting WFI wakes up
  logic wfi_wake;
  logic wfi_wake_first;

  // WFI sleeps only while some interrupt is enabled in mie: with none enabled nothing could end
  // the wait (a debug halt aside), so it completes at once, as the ISA permits. A halt request
  // wakes a waiting WFI, but not one in its first cycle: that one halts before (the decision)
  // or, behind a busy multiply/divide in execute, enters the wait and wakes in the next cycle,
  // so that the request does not reach the first cycle's completion (ready_o).
  assign wfi_wake_first = irq_pending_i || !irq_enabled_i || step_i;
  assign wfi_wake = wfi_wake_first || halt_req_i;
  assign wfi_done = (state_q == WB_WFI) && wfi_wake;

  assign ready_first = first && ((!is_mem_i && (!exwb_i.wfi || wfi_wake_first) &&
                                  !fence_wait) || raw_use ||
                                 (is_mem_i && post_cand_i && lsu_post_ready_i) ||
                                 (is_mem_i && post_rb_cand_i && lsu_post_rb_ready_i));
  assign rsp_ready = lsu_rsp_valid_i && ((state_q == WB_RSP) || (first && exwb_i.early));
  assign ready_o = (!exwb_valid_i && !replay) || ready_first || wfi_done || rsp_ready;
  assign rsp_trap_o = rsp_done_o && lsu_rsp_err_i;
  // FENCE (any pred/succ) from the raw bits: a legal MISC-MEM instruction with funct3 FENCE (a
  // compressed instruction has raw[1:0] != 2'b11 and never matches; illegal ones trap first).
  assign is_fence = (exwb_i.raw[6:0] == OPC_MISC_MEM) && (exwb_i.raw[14:12] == F3_FENCE);
  assign fence_wait = (exwb_i.fence_i || is_fence) && !lsu_all_idle_i;
  assign post = go && is_mem_i && post_cand_i && lsu_post_ready_i;
  assign post_rb = go && is_mem_i && post_rb_cand_i && lsu_post_rb_ready_i;

  // Only some fields of the execute/writeback register and of the load's record are used here.
  logic unused_mem;
  assign unused_mem = ^{exwb_i, ret_i};

  assign first_o = first;
  assign idle_o = (state_q == WB_IDLE);
  assign complete_o = (go && !is_mem_i && (!exwb_i.wfi || wfi_wake_first) && !fence_wait) ||
                      post || post_rb || wfi_done || raw_spec;
  assign raw_use_o = raw_use;
  assign lsu_raw_take_o = raw_spec;

  // ------------------------------------------------------------------------------------------
  // State
  // ------------------------------------------------------------------------------------------
  always_comb begin
    state_d = state_q;
    port_d  = port_q;
    unique case (state_q)
      WB_IDLE: begin
        if (go) begin
          if (is_mem_i && exwb_i.early) begin
            state_d = (lsu_rsp_valid_i || raw_use) ? WB_IDLE : WB_RSP;
            port_d  = DPORT_TCM;
          end else if (is_mem_i && !post_cand_i && !post_rb_cand_i) begin
            state_d = WB_REQ;
            port_d  = port_sel_i;
          end else if (exwb_i.wfi && !wfi_wake_first) begin
            state_d = WB_WFI;
          end
        end
      end
      WB_REQ: begin
        if (lsu_grant_i) begin
          state_d = WB_RSP;
        end
      end
      WB_RSP: begin
        if (lsu_rsp_valid_i) begin
          state_d = WB_IDLE;
        end
      end
      default: begin  // WB_WFI
        if (wfi_wake) begin
          state_d = WB_IDLE;
        end
      end
    endcase
  end

  assign lsu_req_valid_o = (state_q == WB_REQ);
  assign lsu_rsp_wait_o = (state_q == WB_RSP);
  assign lsu_port_o = port_q;
  assign lsu_post_o = post;
  assign lsu_post_rb_o = post_rb;
  assign lsu_post_port_o = port_sel_i;

  // Early loads (requested from decode): the request waits while writeback holds an access that
  // is older and not yet granted, or any access to another port (program order). A load is
  // requested early only when nothing can hold it in execute past its response: no WFI, FENCE
  // or FENCE.I ahead of it (execute is checked by decode's caller, see idscp_cc_core). The other
  // holds of writeback are its data accesses (the request waits behind them, and their response
  // comes first) and the one-cycle replay (the load then takes its response in its first cycle).
  assign lsu_early_block_o = exwb_valid_i && is_mem_i && !exwb_i.early &&
                             ((state_q != WB_RSP) || (port_q != DPORT_TCM));
  assign early_allow_o = !(exwb_valid_i && (exwb_i.wfi || exwb_i.fence_i || is_fence)) &&
                         (state_q != WB_WFI);

  // A response comes only to an access waiting for it, or to an early load in its first cycle.
  logic rsp_expected;
  assign rsp_expected = (state_q == WB_RSP) ||
                        (exwb_valid_i && exwb_i.early && (state_q == WB_IDLE));
  `IDSCP_ASSERT(RspOnlyWhenWaiting, lsu_rsp_valid_i |-> rsp_expected, clk_i, rst_ni)
  `IDSCP_ASSERT(IdleWhileHalted, halted_i |-> (state_q == WB_IDLE), clk_i, rst_ni)
  // A replay follows a load completed with its raw word; it never follows a halt or a replay.
  `IDSCP_ASSERT(ReplayAfterSpec, replay |-> (!halted_i && (state_q == WB_IDLE) && !step_i), clk_i,
                rst_ni)
  `IDSCP_ASSERT(SpecIsLoad, raw_spec |-> (exwb_i.load && (exwb_i.res_sel == RES_LOAD)), clk_i,
                rst_ni)
  `IDSCP_ASSERT(ReplayNotTwice, replay |=> !replay, clk_i, rst_ni)

endmodule
