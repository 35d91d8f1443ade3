// idscp_cc_wb: memory/writeback stage of the control core (MEM/WB): commit, traps and debug.
// Function: in the first cycle of an instruction in writeback it decides, in priority order: debug
// halt request, interrupt, execute trigger, fetch fault, illegal instruction (decoder, CSR check,
// MRET in U mode), ECALL/EBREAK, load/store trigger (matched in execute), misaligned address,
// access fault (region or PMP). A full-word TCM store is posted to the LSU store buffer and a
// store to a register segment to the LSU register-bus store buffer; both retire at once (FENCE
// and FENCE.I wait until every posted store is answered); an early load (read requested from
// decode) waits for its response (state RSP); other accesses present their request from flops
// (state REQ), wait for the response and complete or take a precise access fault in the response
// cycle. Other instructions complete in
// the first cycle; WFI waits for a pending interrupt (when mie enables any). Completion writes rd
// and performs the CSR access; the retire record of a completion or trap is registered
// (idscp_cc_retire). Traps, MRET, FENCE.I and CSR writes redirect fetch and flush the younger
// stages. Debug: halt entry, resume, single step and the abstract register/CSR access while halted;
// a halt request with writeback empty halts at once before the oldest instruction of the pipeline.
// A halt request never abandons a multiply/divide that has started: it waits while one is busy in
// execute, and with one in writeback it lets it complete (or trap) and halts after it.
// Latency: one cycle for non-memory instructions and posted stores; a data access takes request
// + response time; the retire record follows one cycle after the commit.
`include "idscp_assert.svh"

module idscp_cc_wb #(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain
) (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    // Execute/writeback register
    input  logic                                               exwb_valid_i,
    input  idscp_cc_pkg::exwb_t                                exwb_i,
    output logic                                               wb_ready_o,
    // Hazard and bypass information for decode
    output logic                                               wb_valid_o,
    output logic                                               wb_write_o,
    output idscp_pkg::word_t                                   wb_wdata_o,
    // Redirect and flush of the younger stages, fetch hold while halted
    output logic                                               redirect_valid_o,
    output idscp_pkg::addr_t                                   redirect_pc_o,
    output logic                                               halted_o,
    // Register file write port and debug read port
    output logic                                               rf_we_o,
    output idscp_cc_pkg::reg_idx_t                             rf_waddr_o,
    output idscp_pkg::word_t                                   rf_wdata_o,
    output idscp_cc_pkg::reg_idx_t                             rf_dbg_raddr_o,
    input  idscp_pkg::word_t                                   rf_dbg_rdata_i,
    // CSR file access
    output logic                   [               11:0]       csr_addr_o,
    output idscp_cc_pkg::csr_op_e                              csr_op_o,
    output logic                                               csr_we_o,
    output idscp_pkg::word_t                                   csr_wdata_o,
    output logic                                               csr_dbg_o,
    output logic                                               csr_commit_o,
    input  idscp_pkg::word_t                                   csr_rdata_i,
    input  logic                                               csr_illegal_i,
    // CSR state updates
    output logic                                               trap_o,
    output idscp_pkg::word_t                                   trap_cause_o,
    output idscp_pkg::word_t                                   trap_tval_o,
    output idscp_pkg::addr_t                                   trap_epc_o,
    output logic                                               mret_o,
    output logic                                               retire_o,
    output logic                                               dbg_halt_o,
    output idscp_pkg::addr_t                                   dbg_dpc_o,
    output logic                   [                2:0]       dbg_cause_o,
    output logic                                               dbg_resume_o,
    // CSR state
    input  idscp_riscv_pkg::priv_e                             priv_i,
    input  logic                                               data_priv_m_i,
    input  idscp_pkg::addr_t                                   mtvec_i,
    input  idscp_pkg::addr_t                                   mepc_i,
    input  idscp_pkg::addr_t                                   dpc_i,
    input  logic                                               dcsr_step_i,
    input  logic                                               dcsr_ebreakm_i,
    input  logic                                               dcsr_ebreaku_i,
    input  logic                   [Cfg.pmp_regions-1:0][ 7:0] pmp_cfg_i,
    input  logic                   [Cfg.pmp_regions-1:0][31:0] pmp_addr_i,
    input  logic                                               irq_pending_i,
    input  logic                                               irq_enabled_i,
    input  logic                                               irq_take_i,
    input  idscp_pkg::word_t                                   irq_cause_i,
    // Data access through the LSU
    output logic                                               lsu_req_valid_o,
    output logic                                               lsu_rsp_wait_o,
    output idscp_cc_pkg::dport_e                               lsu_port_o,
    output logic                                               lsu_post_o,
    input  logic                                               lsu_post_ready_i,
    output logic                                               lsu_post_rb_o,
    output idscp_cc_pkg::dport_e                               lsu_post_port_o,
    input  logic                                               lsu_post_rb_ready_i,
    input  logic                                               lsu_all_idle_i,
    output logic                                               lsu_early_block_o,
    output logic                                               early_allow_o,
    input  logic                                               lsu_grant_i,
    input  logic                                               lsu_rsp_valid_i,
    input  logic                                               lsu_rsp_err_i,
    input  idscp_pkg::word_t                                   lsu_load_data_i,
    // Raw TCM word (speculative load completion) and the corrected response (replay)
    input  logic                                               lsu_raw_own_i,
    input  idscp_pkg::word_t                                   lsu_raw_data_i,
    input  logic                                               lsu_raw_syn_i,
    output logic                                               lsu_raw_take_o,
    input  idscp_pkg::dword_t                                  lsu_tcm_rdata_i,
    input  logic                                               lsu_tcm_err_i,
    output logic                                               wb_raw_o,
    output logic                                               replay_o,
    output idscp_pkg::word_t                                   replay_data_o,
    output logic                                               unretire_o,
    // Oldest instruction not yet in writeback (halt with writeback empty)
    input  logic                                               released_i,
    input  idscp_pkg::addr_t                                   pipe_pc_i,
    // A multiply/divide in execute has started (from flops)
    input  logic                                               ex_md_busy_i,
    // Debug access port (abstract-access request registered by idscp_cc_core)
    input  idscp_pkg::dbg_req_t                                dbg_req_i,
    output idscp_pkg::dbg_rsp_t                                dbg_rsp_o,
    // Retire record
    output idscp_pkg::retire_t                                 retire_rec_o,
    // Voter disagreement
    output logic                                               tmr_err_o
);

  import idscp_pkg::*;
  import idscp_riscv_pkg::*;
  import idscp_cc_pkg::*;

  `IDSCP_STATIC_ASSERT(g_cfg_check, idscp_cfg_pkg::cfg_check(Cfg), "idscp_cc_wb: illegal Cfg")

  localparam logic [TcmWindowBits:0] ItcmLimit = (TcmWindowBits + 1)'(Cfg.itcm_bytes);
  localparam logic [TcmWindowBits:0] DtcmLimit = (TcmWindowBits + 1)'(Cfg.dtcm_bytes);
  localparam int unsigned NumGpr = 16;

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
  logic halted_d;
  logic halted_q;
  logic step_d;
  logic step_q;
  logic acc_done_d;
  logic acc_done_q;
  logic acc_error_d;
  logic acc_error_q;
  word_t acc_rdata_d;
  word_t acc_rdata_q;
  logic spec_d;
  logic spec_q;
  logic syn_q;
  word_t old_q;
  logic [9:0] err;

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
  idscp_tmr_reg #(
      .Width(1)
  ) u_halted_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(halted_d),
      .q_o(halted_q),
      .err_o(err[2])
  );
  idscp_tmr_reg #(
      .Width(1)
  ) u_step_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(step_d),
      .q_o(step_q),
      .err_o(err[3])
  );
  idscp_tmr_reg #(
      .Width(1)
  ) u_acc_done_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(acc_done_d),
      .q_o(acc_done_q),
      .err_o(err[4])
  );
  idscp_tmr_reg #(
      .Width(1)
  ) u_acc_error_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(acc_error_d),
      .q_o(acc_error_q),
      .err_o(err[5])
  );
  idscp_tmr_reg #(
      .Width(XLen)
  ) u_acc_rdata_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(acc_rdata_d),
      .q_o(acc_rdata_q),
      .err_o(err[6])
  );

  // Speculative load completion: spec_q (the load of the last cycle completed with its raw TCM
  // word), syn_q (that word's syndrome was non-zero), old_q (the value rd had before it).
  idscp_tmr_reg #(
      .Width(2)
  ) u_spec_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i({spec_d, lsu_raw_syn_i}),
      .q_o({spec_q, syn_q}),
      .err_o(err[8])
  );
  idscp_tmr_reg #(
      .Width(XLen)
  ) u_old_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(spec_d),
      .d_i(rf_dbg_rdata_i),
      .q_o(old_q),
      .err_o(err[9])
  );

  assign tmr_err_o = |err;

  // ------------------------------------------------------------------------------------------
  // Replay of a load completed with its raw TCM word whose syndrome was non-zero: in the next
  // cycle (replay) writeback, execute and decode hold; the load's record and register get the
  // corrected word, or, for an uncorrectable word, the load takes its access fault: the record
  // becomes the trap's, rd gets its old value back and minstret its count. All from flops.
  // ------------------------------------------------------------------------------------------
  logic     replay;
  logic     rep_trap;
  logic     rep_unsigned;
  word_t    rep_data;
  ret_rec_t ret_q;  // record of the load (registered in idscp_cc_retire)

  assign replay = spec_q && syn_q;
  assign rep_trap = replay && lsu_tcm_err_i;
  assign rep_unsigned = (ret_q.insn[1:0] == 2'b11) && ret_q.insn[14];
  assign rep_data = load_align(lsu_tcm_rdata_i, ret_q.mem_addr[2:0], ret_q.mem_size, rep_unsigned);
  assign replay_o = replay;
  assign replay_data_o = rep_data;
  assign unretire_o = rep_trap;

  // ------------------------------------------------------------------------------------------
  // Checks of the instruction in its first writeback cycle
  // ------------------------------------------------------------------------------------------
  logic first;
  logic is_mem;
  addr_t addr;
  region_e region;
  logic misaligned;
  logic region_fault;
  dport_e port_sel;
  logic pmp_deny;
  logic trig_ls;
  logic trig_ls_halt;
  logic ebreak_dbg;
  logic is_csr;
  logic illegal;

  logic exwb_i_valid_mem;

  assign first = exwb_valid_i && (state_q == WB_IDLE) && !halted_q && !replay;
  assign exwb_i_valid_mem = exwb_valid_i && (exwb_i.load || exwb_i.store);
  assign is_mem = exwb_i.load || exwb_i.store;
  assign addr = exwb_i.result;
  assign region = decode_region(addr);
  assign is_csr = (exwb_i.csr_op != CSR_OP_NONE);

  always_comb begin
    unique case (exwb_i.mem_size)
      MEM_SIZE_B: misaligned = 1'b0;
      MEM_SIZE_H: misaligned = addr[0];
      default:    misaligned = (addr[1:0] != 2'b00);
    endcase
  end

  always_comb begin
    port_sel = DPORT_MEM;
    region_fault = 1'b0;
    unique case (region)
      REGION_ITCM: begin
        port_sel = DPORT_TCM;
        region_fault = ({1'b0, addr[TcmWindowBits-1:0]} >= ItcmLimit);
      end
      REGION_DTCM: begin
        port_sel = DPORT_TCM;
        region_fault = ({1'b0, addr[TcmWindowBits-1:0]} >= DtcmLimit);
      end
      REGION_SHARED:   port_sel = DPORT_RBS;
      REGION_PRIVATE:  port_sel = DPORT_RBP;
      REGION_EXTERNAL: port_sel = DPORT_MEM;
      default:         region_fault = 1'b1;  // AXI subordinate registers, fast page, hole
    endcase
  end

  idscp_cc_pmp #(
      .Cfg(Cfg)
  ) u_pmp (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (pmp_cfg_i),
      .addr_i       (pmp_addr_i),
      .access_addr_i(addr),
      .priv_m_i     (data_priv_m_i),
      .read_i       (exwb_i.load),
      .write_i      (exwb_i.store),
      .exec_i       (1'b0),
      .deny_o       (pmp_deny)
  );

  // Load/store triggers are matched in execute on the data address (exwb_i.trig_ls).
  assign trig_ls = exwb_i.trig_ls;
  assign trig_ls_halt = exwb_i.trig_ls_halt;

  // A full-word TCM store is posted to the store buffer and retires in its first cycle: the TCM
  // cannot answer a full-lane write with an error, so nothing is lost by not waiting. Sub-word
  // TCM stores (read-modify-write in the TCM, which answers an uncorrectable word with an error),
  // loads and external stores wait for their response and stay precise. A store of any size to
  // a register segment is posted to the register-bus store buffer and retires in its first
  // cycle; its error response can no longer fault precisely and pulses bus_err_o instead.
  logic post_cand;
  logic post_rb_cand;

  assign post_cand = exwb_i.store && (port_sel == DPORT_TCM) && (exwb_i.mem_size == MEM_SIZE_W);
  assign post_rb_cand = exwb_i.store && ((port_sel == DPORT_RBS) || (port_sel == DPORT_RBP));
  assign ebreak_dbg = exwb_i.ebreak && ((priv_i == PRIV_M) ? dcsr_ebreakm_i : dcsr_ebreaku_i);
  assign illegal = exwb_i.illegal || (is_csr && csr_illegal_i) ||
                   (exwb_i.mret && (priv_i == PRIV_U));

  // Debug halt request and a multiply/divide: one that has started in execute is never abandoned
  // (a debugger halting more often than every 35 cycles would otherwise restart it for ever), so
  // the request waits while execute holds a busy one (halt_wait), and a multiply/divide in
  // writeback (its 35 cycles spent) completes or traps and the core halts after it (halt_after),
  // as after a single step. All terms come from flops; they only gate the request at the head of
  // the decision below.
  logic md_wb;  // writeback holds a multiply/divide
  logic halt_wait;
  logic halt_before;  // halt before the instruction in writeback
  logic halt_after;  // halt after the instruction in writeback

  assign md_wb = (exwb_i.res_sel == RES_MULDIV);
  assign halt_wait = ex_md_busy_i;
  assign halt_before = dbg_req_i.halt_req && !md_wb && !halt_wait;
  assign halt_after = dbg_req_i.halt_req && md_wb;

  // Decision of the first cycle, highest priority first.
  logic        pre_halt;  // enter debug before the instruction
  logic  [2:0] pre_halt_cause;
  logic        pre_trap;  // take a trap instead of the instruction
  word_t       pre_cause;
  word_t       pre_tval;

  always_comb begin
    pre_halt = 1'b0;
    pre_halt_cause = DBG_CAUSE_HALTREQ;
    pre_trap = 1'b0;
    pre_cause = '0;
    pre_tval = '0;
    if (halt_before) begin
      pre_halt = 1'b1;
    end else if (irq_take_i && !step_q && !dbg_req_i.halt_req) begin
      pre_trap  = 1'b1;
      pre_cause = irq_cause_i;
    end else if (exwb_i.trig_exec) begin
      pre_halt = exwb_i.trig_exec_halt;
      pre_halt_cause = DBG_CAUSE_TRIGGER;
      pre_trap = !exwb_i.trig_exec_halt;
      pre_cause = word_t'(EXC_BREAKPOINT);
      pre_tval = exwb_i.pc;
    end else if (exwb_i.fetch_fault) begin
      pre_trap  = 1'b1;
      pre_cause = word_t'(EXC_INSN_ACCESS);
      pre_tval  = exwb_i.fault_addr;
    end else if (illegal) begin
      pre_trap  = 1'b1;
      pre_cause = word_t'(EXC_ILLEGAL_INSN);
      pre_tval  = exwb_i.raw;
    end else if (exwb_i.ecall) begin
      pre_trap  = 1'b1;
      pre_cause = (priv_i == PRIV_M) ? word_t'(EXC_ECALL_M) : word_t'(EXC_ECALL_U);
    end else if (exwb_i.ebreak) begin
      pre_halt = ebreak_dbg;
      pre_halt_cause = DBG_CAUSE_EBREAK;
      pre_trap = !ebreak_dbg;
      pre_cause = word_t'(EXC_BREAKPOINT);
      pre_tval = exwb_i.pc;
    end else if (is_mem && trig_ls) begin
      pre_halt = trig_ls_halt;
      pre_halt_cause = DBG_CAUSE_TRIGGER;
      pre_trap = !trig_ls_halt;
      pre_cause = word_t'(EXC_BREAKPOINT);
      pre_tval = addr;
    end else if (is_mem && misaligned) begin
      pre_trap  = 1'b1;
      pre_cause = exwb_i.store ? word_t'(EXC_STORE_MISALIGNED) : word_t'(EXC_LOAD_MISALIGNED);
      pre_tval  = addr;
    end else if (is_mem && (region_fault || pmp_deny)) begin
      pre_trap  = 1'b1;
      pre_cause = exwb_i.store ? word_t'(EXC_STORE_ACCESS) : word_t'(EXC_LOAD_ACCESS);
      pre_tval  = addr;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Completion, trap and debug events of this cycle
  // ------------------------------------------------------------------------------------------
  logic  wfi_wake;
  logic  rsp_done;
  logic  complete;  // the instruction retires this cycle
  logic  rsp_trap;
  logic  trap_wb;  // the instruction in writeback traps
  logic  trap;
  word_t cause;
  word_t tval;
  logic  step_halt;  // single step finished: halt after this instruction or trap
  logic  md_halt;  // halt request: halt after this multiply/divide or its trap
  logic  resume;
  addr_t trap_vector;
  addr_t next_pc;

  // WFI sleeps only while some interrupt is enabled in mie: with none enabled nothing could end
  // the wait (a debug halt aside), so it completes at once, as the ISA permits.
  assign wfi_wake = irq_pending_i || !irq_enabled_i || dbg_req_i.halt_req || step_q;
  // An early load may receive its response already in its first cycle.
  logic rsp_expect;  // a data response arriving now is writeback's

  // The raw word of an early load arrives in its first cycle when execute did not hold it: the
  // load completes with it (raw_use and the owner flop are flops; not while single-stepping, so
  // that a replay never follows a halt).
  logic raw_use;
  logic raw_spec;

  assign raw_use = (state_q == WB_IDLE) && exwb_i.early && lsu_raw_own_i && !step_q;
  assign raw_spec = first && raw_use && !pre_halt && !pre_trap;
  assign spec_d = raw_spec;
  assign lsu_raw_take_o = raw_spec;
  assign wb_raw_o = raw_use;

  assign rsp_expect = (state_q == WB_RSP) || (first && exwb_i.early && !pre_halt && !pre_trap);
  assign rsp_done = lsu_rsp_valid_i && rsp_expect;
  assign rsp_trap = rsp_done && lsu_rsp_err_i;
  logic post;
  logic post_rb;
  logic is_fence;
  logic fence_wait;  // FENCE and FENCE.I wait until every posted store is answered

  // FENCE (any pred/succ) from the raw bits: a legal MISC-MEM instruction with funct3 FENCE (a
  // compressed instruction has raw[1:0] != 2'b11 and never matches; illegal ones trap first).
  assign is_fence = (exwb_i.raw[6:0] == OPC_MISC_MEM) && (exwb_i.raw[14:12] == F3_FENCE);
  assign fence_wait = (exwb_i.fence_i || is_fence) && !lsu_all_idle_i;
  assign post = first && !pre_halt && !pre_trap && is_mem && post_cand && lsu_post_ready_i;
  assign post_rb = first && !pre_halt && !pre_trap && is_mem && post_rb_cand && lsu_post_rb_ready_i;
  // Completion and trap apart from a data response (complete_base, trap_base): the response
  // valid joins them last, and wb_ready_o takes it in a single term (a response ends the
  // instruction either way, by completion or by an access fault), because it is the head of the
  // completion chain through execute and decode into fetch.
  logic complete_base;
  logic trap_base;

  assign complete_base = (first && !pre_halt && !pre_trap && !is_mem &&
                          (!exwb_i.wfi || wfi_wake) && !fence_wait) || post || post_rb ||
                         ((state_q == WB_WFI) && wfi_wake) || raw_spec;
  assign trap_base = first && pre_trap && !pre_halt;
  assign complete = complete_base || (rsp_done && !lsu_rsp_err_i);
  assign trap_wb = trap_base || rsp_trap;
  assign trap = trap_wb || rep_trap;
  always_comb begin
    cause = pre_cause;
    tval  = pre_tval;
    if (rep_trap) begin
      cause = word_t'(EXC_LOAD_ACCESS);
      tval  = ret_q.mem_addr;
    end else if (rsp_trap) begin
      cause = exwb_i.store ? word_t'(EXC_STORE_ACCESS) : word_t'(EXC_LOAD_ACCESS);
      tval  = addr;
    end
  end
  assign step_halt = step_q && (complete || trap_wb);
  assign md_halt   = halt_after && (complete || trap_wb);
  // A halt request with writeback empty halts at once, before the oldest instruction in the
  // pipeline (pipe_pc_i: execute, else the IR, else the next pc of fetch); the redirect flushes
  // decode and execute. A multiply/divide in execute that has not started yet is flushed with
  // nothing lost; a busy one holds the halt until it reaches writeback (halt_after).
  logic idle_halt;

  assign idle_halt = dbg_req_i.halt_req && released_i && !halted_q && !exwb_valid_i &&
                     (state_q == WB_IDLE) && !halt_wait && !replay;
  assign resume = halted_q && dbg_req_i.resume_req;

  // Vectored mode adds 4 * cause for interrupts.
  assign trap_vector = (mtvec_i[0] && cause[XLen-1]) ?
                       ({mtvec_i[XLen-1:2], 2'b00} + {cause[XLen-3:0], 2'b00}) :
                       {mtvec_i[XLen-1:2], 2'b00};
  assign next_pc = exwb_i.mret ? mepc_i : exwb_i.npc;

  always_comb begin
    redirect_valid_o = 1'b0;
    redirect_pc_o = next_pc;
    if (resume) begin
      redirect_valid_o = 1'b1;
      redirect_pc_o = dpc_i;
    end else if (idle_halt) begin
      redirect_valid_o = 1'b1;
      redirect_pc_o = pipe_pc_i;
    end else if (first && pre_halt) begin
      redirect_valid_o = 1'b1;
      redirect_pc_o = exwb_i.pc;
    end else if (trap) begin
      redirect_valid_o = 1'b1;
      redirect_pc_o = trap_vector;
    end else if (complete) begin
      redirect_valid_o = exwb_i.mret || exwb_i.fence_i || (is_csr && exwb_i.csr_we) || step_q ||
                         halt_after;
      redirect_pc_o = next_pc;
    end
  end

  assign dbg_halt_o = (first && pre_halt) || step_halt || md_halt || idle_halt;
  always_comb begin
    if (step_halt) begin
      dbg_cause_o = DBG_CAUSE_STEP;
    end else if (md_halt) begin
      dbg_cause_o = DBG_CAUSE_HALTREQ;
    end else begin
      dbg_cause_o = pre_halt_cause;
    end
  end
  always_comb begin
    if (idle_halt) begin
      dbg_dpc_o = pipe_pc_i;
    end else if (first && pre_halt) begin
      dbg_dpc_o = exwb_i.pc;
    end else if (trap) begin
      dbg_dpc_o = trap_vector;
    end else begin
      dbg_dpc_o = next_pc;
    end
  end
  assign dbg_resume_o = resume;

  assign trap_o = trap;
  assign trap_cause_o = cause;
  assign trap_tval_o = tval;
  assign trap_epc_o = rep_trap ? ret_q.pc : exwb_i.pc;
  assign mret_o = complete && exwb_i.mret;
  assign retire_o = complete;

  assign wb_ready_o = (!exwb_valid_i && !replay) || complete_base || trap_base ||
                      (first && pre_halt) || rsp_done;
  assign wb_valid_o = exwb_valid_i && !halted_q;
  assign halted_o = halted_q;

  // ------------------------------------------------------------------------------------------
  // State
  // ------------------------------------------------------------------------------------------
  always_comb begin
    state_d = state_q;
    port_d  = port_q;
    unique case (state_q)
      WB_IDLE: begin
        if (first && !pre_halt && !pre_trap) begin
          if (is_mem && exwb_i.early) begin
            state_d = (lsu_rsp_valid_i || raw_use) ? WB_IDLE : WB_RSP;
            port_d  = DPORT_TCM;
          end else if (is_mem && !post_cand && !post_rb_cand) begin
            state_d = WB_REQ;
            port_d  = port_sel;
          end else if (exwb_i.wfi && !wfi_wake) begin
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

  always_comb begin
    halted_d = halted_q;
    step_d   = step_q;
    if (dbg_halt_o) begin
      halted_d = 1'b1;
      step_d   = 1'b0;
    end else if (resume) begin
      halted_d = 1'b0;
      step_d   = dcsr_step_i || dbg_req_i.step;
    end
  end

  assign lsu_req_valid_o = (state_q == WB_REQ);
  assign lsu_rsp_wait_o = (state_q == WB_RSP);
  assign lsu_port_o = port_q;
  assign lsu_post_o = post;
  assign lsu_post_rb_o = post_rb;
  assign lsu_post_port_o = port_sel;

  // Early loads (requested from decode): the request waits while writeback holds an access that
  // is older and not yet granted, or any access to another port (program order). A load is
  // requested early only when nothing can hold it in execute past its response: no WFI or
  // FENCE.I ahead of it (execute is checked by decode's caller, see idscp_cc_core).
  assign lsu_early_block_o = exwb_i_valid_mem && !exwb_i.early &&
                             ((state_q != WB_RSP) || (port_q != DPORT_TCM));
  assign early_allow_o = !(exwb_valid_i && (exwb_i.wfi || exwb_i.fence_i)) && (state_q != WB_WFI);

  // ------------------------------------------------------------------------------------------
  // Register write, CSR access and debug abstract access
  // ------------------------------------------------------------------------------------------
  word_t wb_wdata;
  logic  acc_gpr;
  logic  acc_csr;
  logic  acc_gpr_bad;

  always_comb begin
    unique case (exwb_i.res_sel)
      RES_LOAD: wb_wdata = raw_use ? lsu_raw_data_i : lsu_load_data_i;
      RES_CSR:  wb_wdata = csr_rdata_i;
      default:  wb_wdata = exwb_i.result;
    endcase
  end

  assign wb_write_o = complete && exwb_i.rd_we;
  assign wb_wdata_o = wb_wdata;

  assign acc_gpr = halted_q && dbg_req_i.acc_valid && !dbg_req_i.acc_csr;
  assign acc_csr = halted_q && dbg_req_i.acc_valid && dbg_req_i.acc_csr;
  assign acc_gpr_bad = (dbg_req_i.acc_addr[4:0] >= 5'(NumGpr));

  always_comb begin
    rf_we_o = wb_write_o;
    rf_waddr_o = exwb_i.rd;
    rf_wdata_o = wb_wdata;
    if (replay) begin
      rf_we_o = ret_q.rd_we;
      rf_waddr_o = ret_q.rd;
      rf_wdata_o = rep_trap ? old_q : rep_data;
    end else if (halted_q) begin
      rf_we_o = acc_gpr && dbg_req_i.acc_write && !acc_gpr_bad;
      rf_waddr_o = dbg_req_i.acc_addr[RegIdxW-1:0];
      rf_wdata_o = dbg_req_i.acc_wdata;
    end
  end

  // The debug read port serves the abstract access while halted, else it reads the old value of
  // the rd of the instruction in writeback (old_q, for a replayed load's access fault).
  assign rf_dbg_raddr_o = halted_q ? dbg_req_i.acc_addr[RegIdxW-1:0] : exwb_i.rd;

  always_comb begin
    csr_addr_o = exwb_i.raw[31:20];
    csr_op_o = exwb_i.csr_op;
    csr_we_o = exwb_i.csr_we;
    csr_wdata_o = exwb_i.sdata;
    csr_dbg_o = 1'b0;
    csr_commit_o = complete && is_csr;
    if (halted_q) begin
      csr_addr_o = dbg_req_i.acc_addr;
      csr_op_o = CSR_OP_RW;
      csr_we_o = dbg_req_i.acc_write;
      csr_wdata_o = dbg_req_i.acc_wdata;
      csr_dbg_o = 1'b1;
      csr_commit_o = acc_csr;
    end
  end

  always_comb begin
    acc_done_d  = dbg_req_i.acc_valid;
    acc_error_d = !halted_q || (acc_gpr && acc_gpr_bad) || (acc_csr && csr_illegal_i);
    acc_rdata_d = acc_csr ? csr_rdata_i : rf_dbg_rdata_i;
    if (!dbg_req_i.acc_valid) begin
      acc_error_d = 1'b0;
      acc_rdata_d = acc_rdata_q;
    end else if (acc_error_d) begin
      acc_rdata_d = '0;
    end
  end

  always_comb begin
    dbg_rsp_o = '0;
    dbg_rsp_o.halted = halted_q;
    dbg_rsp_o.acc_done = acc_done_q;
    dbg_rsp_o.acc_error = acc_error_q;
    dbg_rsp_o.acc_rdata = acc_rdata_q;
  end

  // ------------------------------------------------------------------------------------------
  // Retire record of this cycle's completion or trap; idscp_cc_retire registers it, so the
  // record appears on retire_o in the next cycle.
  // ------------------------------------------------------------------------------------------
  logic           ret_valid_d;
  ret_rec_t       ret_d;
  logic     [3:0] ret_be;

  always_comb begin
    unique case (exwb_i.mem_size)
      MEM_SIZE_B: ret_be = 4'b0001;
      MEM_SIZE_H: ret_be = 4'b0011;
      default:    ret_be = 4'b1111;
    endcase
  end

  assign ret_valid_d = complete || trap || replay;

  always_comb begin
    ret_d = '0;
    if (replay) begin
      ret_d = ret_q;
      ret_d.rd_wdata = ret_q.rd_we ? rep_data : '0;
      if (rep_trap) begin
        ret_d = '0;
        ret_d.pc = ret_q.pc;
        ret_d.insn = ret_q.insn;
        ret_d.trap = 1'b1;
        ret_d.cause_code = cause[4:0];
        ret_d.mem_size = ret_q.mem_size;
      end
    end else begin
      ret_d.pc = exwb_i.pc;
      ret_d.insn = exwb_i.raw;
      ret_d.trap = trap;
      ret_d.cause_irq = trap && cause[XLen-1];
      ret_d.cause_code = trap ? cause[4:0] : '0;
      ret_d.mem_size = exwb_i.mem_size;
      if (complete) begin
        ret_d.rd_we = exwb_i.rd_we;
        ret_d.rd = exwb_i.rd_we ? exwb_i.rd : '0;
        ret_d.rd_wdata = exwb_i.rd_we ? wb_wdata : '0;
        ret_d.mem_valid = is_mem;
        ret_d.mem_write = exwb_i.store;
        ret_d.mem_addr = is_mem ? addr : '0;
        ret_d.mem_wdata = exwb_i.store ?
                        (exwb_i.sdata & {{8{ret_be[3]}}, {8{ret_be[2]}},
                                         {8{ret_be[1]}}, {8{ret_be[0]}}}) : '0;
      end
    end
  end

  idscp_cc_retire #(
      .Cfg(Cfg)
  ) u_retire (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (ret_valid_d),
      .rec_i    (ret_d),
      .cancel_i (replay),
      .rec_o    (ret_q),
      .retire_o (retire_rec_o),
      .tmr_err_o(err[7])
  );

  // Length and load extension are handled by execute and the LSU; mtvec bit 1 reads zero.
  logic unused_wb;
  assign unused_wb = ^{exwb_i.compressed, exwb_i.mem_unsigned, mtvec_i[1]};

  `IDSCP_ASSERT(LoadOrStore, exwb_valid_i |-> !(exwb_i.load && exwb_i.store), clk_i, rst_ni)
  `IDSCP_ASSERT(NoCompleteAndTrap, !(complete && trap), clk_i, rst_ni)
  `IDSCP_ASSERT(IdleHaltAlone, idle_halt |-> !(complete || trap || step_halt), clk_i, rst_ni)
  // No halt flushes a multiply/divide that has started, but the end of a single step.
  `IDSCP_ASSERT(HaltKeepsMulDiv, (dbg_halt_o && !step_halt) |-> !ex_md_busy_i, clk_i, rst_ni)
  `IDSCP_ASSERT(MdHaltAfterMulDiv, md_halt |-> (first && md_wb), clk_i, rst_ni)
  // A replay follows a load completed with its raw word; it never follows a halt or a replay.
  `IDSCP_ASSERT(ReplayAfterSpec, replay |-> (!halted_q && (state_q == WB_IDLE) && !step_q), clk_i,
                rst_ni)
  `IDSCP_ASSERT(SpecIsLoad, raw_spec |-> (exwb_i.load && (exwb_i.res_sel == RES_LOAD)), clk_i,
                rst_ni)
  // A response comes only to an access waiting for it, or to an early load in its first cycle.
  logic rsp_expected;
  assign rsp_expected = (state_q == WB_RSP) ||
                        (exwb_valid_i && exwb_i.early && (state_q == WB_IDLE));
  `IDSCP_ASSERT(RspOnlyWhenWaiting, lsu_rsp_valid_i |-> rsp_expected, clk_i, rst_ni)
  `IDSCP_ASSERT(NoInsnWhileHalted, halted_q |-> !exwb_valid_i, clk_i, rst_ni)
  `IDSCP_ASSERT(IdleWhileHalted, halted_q |-> (state_q == WB_IDLE), clk_i, rst_ni)
  `IDSCP_ASSERT(RetireKnown, !$isunknown(retire_rec_o.valid), clk_i, rst_ni)
  // mcause of this core: bit 31 and a 5-bit code, so the record keeps only those bits.
  `IDSCP_ASSERT(TrapCauseFits, trap |-> (cause[XLen-2:5] == '0), clk_i, rst_ni)

endmodule
