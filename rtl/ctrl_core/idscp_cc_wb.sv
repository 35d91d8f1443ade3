// idscp_cc_wb: memory/writeback stage of the control core (MEM/WB): commit, traps and debug.
// Function: the first cycle of an instruction in writeback takes the decision of
// idscp_cc_wb_check (halt, interrupt, triggers, faults in priority order); its data access runs
// in idscp_cc_wb_mem (posted stores, early loads with the raw TCM word and its replay, requests,
// WFI, FENCE). Completion writes rd and performs the CSR access; the retire record of a
// completion or trap is registered (idscp_cc_retire). Traps, MRET, FENCE.I and CSR writes
// redirect fetch and flush the younger stages. Debug: halt entry (with writeback empty, before
// the oldest instruction; never abandoning a started multiply/divide), resume, single step and
// the abstract register/CSR access while halted.
// Latency: one cycle for non-memory instructions, posted stores and TCM loads answered in their
// first cycle; other accesses take request + response time; a replay adds one cycle; the retire
// record follows one cycle after the commit.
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
    input  logic                                               csr_illegal_i,        // debug access
    input  logic                                               csr_insn_illegal_i,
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

  localparam int unsigned NumGpr = 16;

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
  logic [6:0] err;

  idscp_tmr_reg #(
      .Width(1)
  ) u_halted_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(halted_d),
      .q_o(halted_q),
      .err_o(err[0])
  );
  idscp_tmr_reg #(
      .Width(1)
  ) u_step_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(step_d),
      .q_o(step_q),
      .err_o(err[1])
  );
  idscp_tmr_reg #(
      .Width(1)
  ) u_acc_done_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(acc_done_d),
      .q_o(acc_done_q),
      .err_o(err[2])
  );
  idscp_tmr_reg #(
      .Width(1)
  ) u_acc_error_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(acc_error_d),
      .q_o(acc_error_q),
      .err_o(err[3])
  );
  idscp_tmr_reg #(
      .Width(XLen)
  ) u_acc_rdata_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(acc_rdata_d),
      .q_o(acc_rdata_q),
      .err_o(err[4])
  );

  assign tmr_err_o = |err;

  // ------------------------------------------------------------------------------------------
  // First-cycle decision and data access
  // ------------------------------------------------------------------------------------------
  logic           first;
  logic           is_mem;
  logic           is_csr;
  dport_e         port_sel;
  logic           post_cand;
  logic           post_rb_cand;
  logic           halt_wait;
  logic           halt_after;
  logic           pre_halt;  // enter debug before the instruction
  logic     [2:0] pre_halt_cause;
  logic           pre_trap;  // take a trap instead of the instruction
  word_t          pre_cause;
  word_t          pre_tval;
  logic           wb_idle;
  logic           complete_base;  // completion apart from a data response
  logic           raw_use;
  logic           rsp_done;
  logic           rsp_trap;
  logic           replay;
  logic           rep_trap;
  word_t          rep_data;
  word_t          old_val;
  ret_rec_t       ret_q;  // last registered retire record (idscp_cc_retire): a replayed load's

  idscp_cc_wb_check #(
      .Cfg(Cfg)
  ) u_check (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .exwb_i          (exwb_i),
      .priv_i          (priv_i),
      .data_priv_m_i   (data_priv_m_i),
      .dcsr_ebreakm_i  (dcsr_ebreakm_i),
      .dcsr_ebreaku_i  (dcsr_ebreaku_i),
      .pmp_cfg_i       (pmp_cfg_i),
      .pmp_addr_i      (pmp_addr_i),
      .csr_illegal_i   (csr_insn_illegal_i),
      .irq_take_i      (irq_take_i),
      .irq_cause_i     (irq_cause_i),
      .halt_req_i      (dbg_req_i.halt_req),
      .step_i          (step_q),
      .ex_md_busy_i    (ex_md_busy_i),
      .is_mem_o        (is_mem),
      .is_csr_o        (is_csr),
      .port_sel_o      (port_sel),
      .post_cand_o     (post_cand),
      .post_rb_cand_o  (post_rb_cand),
      .halt_wait_o     (halt_wait),
      .halt_after_o    (halt_after),
      .pre_halt_o      (pre_halt),
      .pre_halt_cause_o(pre_halt_cause),
      .pre_trap_o      (pre_trap),
      .pre_cause_o     (pre_cause),
      .pre_tval_o      (pre_tval)
  );

  idscp_cc_wb_mem #(
      .Cfg(Cfg)
  ) u_mem (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .exwb_valid_i       (exwb_valid_i),
      .exwb_i             (exwb_i),
      .halted_i           (halted_q),
      .step_i             (step_q),
      .pre_ok_i           (!pre_halt && !pre_trap),
      .is_mem_i           (is_mem),
      .port_sel_i         (port_sel),
      .post_cand_i        (post_cand),
      .post_rb_cand_i     (post_rb_cand),
      .irq_pending_i      (irq_pending_i),
      .irq_enabled_i      (irq_enabled_i),
      .halt_req_i         (dbg_req_i.halt_req),
      .first_o            (first),
      .idle_o             (wb_idle),
      .complete_o         (complete_base),
      .raw_use_o          (raw_use),
      .rsp_done_o         (rsp_done),
      .ready_o            (wb_ready_o),
      .rsp_trap_o         (rsp_trap),
      .ret_i              (ret_q),
      .rd_old_i           (rf_dbg_rdata_i),
      .replay_o           (replay),
      .rep_trap_o         (rep_trap),
      .rep_data_o         (rep_data),
      .old_o              (old_val),
      .lsu_req_valid_o    (lsu_req_valid_o),
      .lsu_rsp_wait_o     (lsu_rsp_wait_o),
      .lsu_port_o         (lsu_port_o),
      .lsu_post_o         (lsu_post_o),
      .lsu_post_ready_i   (lsu_post_ready_i),
      .lsu_post_rb_o      (lsu_post_rb_o),
      .lsu_post_port_o    (lsu_post_port_o),
      .lsu_post_rb_ready_i(lsu_post_rb_ready_i),
      .lsu_all_idle_i     (lsu_all_idle_i),
      .lsu_early_block_o  (lsu_early_block_o),
      .early_allow_o      (early_allow_o),
      .lsu_grant_i        (lsu_grant_i),
      .lsu_rsp_valid_i    (lsu_rsp_valid_i),
      .lsu_rsp_err_i      (lsu_rsp_err_i),
      .lsu_raw_own_i      (lsu_raw_own_i),
      .lsu_raw_syn_i      (lsu_raw_syn_i),
      .lsu_raw_take_o     (lsu_raw_take_o),
      .lsu_tcm_rdata_i    (lsu_tcm_rdata_i),
      .lsu_tcm_err_i      (lsu_tcm_err_i),
      .tmr_err_o          (err[6])
  );

  assign wb_raw_o = raw_use;
  assign replay_o = replay;
  assign replay_data_o = rep_data;
  assign unretire_o = rep_trap;

  // ------------------------------------------------------------------------------------------
  // Completion, trap and debug events of this cycle
  // ------------------------------------------------------------------------------------------
  logic  complete;  // the instruction retires this cycle
  logic  trap_wb;  // the instruction in writeback traps
  logic  trap;
  word_t cause;
  word_t tval;
  logic  step_halt;  // single step finished: halt after this instruction or trap
  logic  md_halt;  // halt request: halt after this multiply/divide or its trap
  logic  resume;
  addr_t trap_vector;
  addr_t next_pc;

  // Completion and trap apart from a data response (complete_base from idscp_cc_wb_mem,
  // trap_base); a response ends the instruction, by completion or by an access fault.
  logic  trap_base;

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
      tval  = exwb_i.result;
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
                     wb_idle && !halt_wait && !replay;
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
    end else if (md_halt || idle_halt) begin
      // A halt with writeback empty has only the halt request as its cause; the first-cycle
      // decision reads a writeback register that holds no instruction.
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

  // A CSR instruction or MRET completes in its first cycle exactly when no halt or trap is
  // taken before it (no data access, WFI or FENCE wait). The CSR write and MRET's state change
  // take that first-cycle term, not the completion, which a posted store takes from the
  // same-cycle TCM grant: the grant reaches the CSR file only through retire_o (one flop there).
  logic op_go;

  assign op_go = first && !pre_halt && !pre_trap;

  assign trap_o = trap;
  assign trap_cause_o = cause;
  assign trap_tval_o = tval;
  assign trap_epc_o = rep_trap ? ret_q.pc : exwb_i.pc;
  assign mret_o = op_go && exwb_i.mret;
  assign retire_o = complete;

  assign wb_valid_o = exwb_valid_i && !halted_q;
  assign halted_o = halted_q;

  // ------------------------------------------------------------------------------------------
  // State
  // ------------------------------------------------------------------------------------------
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
      rf_wdata_o = rep_trap ? old_val : rep_data;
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
    csr_commit_o = op_go && is_csr;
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
        ret_d.mem_addr = is_mem ? exwb_i.result : '0;
        ret_d.mem_wdata = exwb_i.store ?
                        (exwb_i.sdata & {{8{ret_be[3]}}, {8{ret_be[2]}},
                                         {8{ret_be[1]}}, {8{ret_be[0]}}}) : '0;
      end
    end
  end

  // Trace fields: a replay is in the cycle after the load's record, before any later
  // instruction completes, so priv_i is still the load's privilege.
  ret_trace_t ret_trace_d;

  assign ret_trace_d.priv = priv_i;
  assign ret_trace_d.tval = (trap && !cause[XLen-1]) ? tval : '0;

  idscp_cc_retire #(
      .Cfg(Cfg)
  ) u_retire (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (ret_valid_d),
      .rec_i    (ret_d),
      .trace_i  (ret_trace_d),
      .cancel_i (replay),
      .rec_o    (ret_q),
      .retire_o (retire_rec_o),
      .tmr_err_o(err[5])
  );

  logic unused_wb;  // length and load extension: execute and LSU; mtvec bit 1 reads zero
  assign unused_wb = ^{exwb_i.compressed, exwb_i.mem_unsigned, mtvec_i[1]};

  `IDSCP_ASSERT(LoadOrStore, exwb_valid_i |-> !(exwb_i.load && exwb_i.store), clk_i, rst_ni)
  `IDSCP_ASSERT(NoCompleteAndTrap, !(complete && trap), clk_i, rst_ni)
  // The first-cycle terms of the CSR write and of MRET are their completion.
  `IDSCP_ASSERT(CsrCommitIsCompletion, (op_go && is_csr) == (complete && is_csr), clk_i, rst_ni)
  `IDSCP_ASSERT(MretIsCompletion, (op_go && exwb_i.mret) == (complete && exwb_i.mret), clk_i,
                rst_ni)
  `IDSCP_ASSERT(IdleHaltAlone, idle_halt |-> !(complete || trap || step_halt), clk_i, rst_ni)
  // No halt flushes a multiply/divide that has started, but the end of a single step.
  `IDSCP_ASSERT(HaltKeepsMulDiv, (dbg_halt_o && !step_halt) |-> !ex_md_busy_i, clk_i, rst_ni)
  `IDSCP_ASSERT(MdHaltAfterMulDiv, md_halt |-> (first && (exwb_i.res_sel == RES_MULDIV)), clk_i,
                rst_ni)
  `IDSCP_ASSERT(NoInsnWhileHalted, halted_q |-> !exwb_valid_i, clk_i, rst_ni)
  `IDSCP_ASSERT(RetireKnown, !$isunknown(retire_rec_o.valid), clk_i, rst_ni)
  // mcause of this core: bit 31 and a 5-bit code, so the record keeps only those bits.
  `IDSCP_ASSERT(TrapCauseFits, trap |-> (cause[XLen-2:5] == '0), clk_i, rst_ni)

endmodule
