// idscp_cp_top: compute pipeline stages D, X, M, W for Cfg.num_cmp_harts fine-grained harts.
// Function: D issues one hart per cycle (round-robin over hazard-free heads), X executes and sends
// memory requests to the load-store unit, M finishes multiplies, W commits or traps precisely per
// hart. Per hart: register file with parity, CSRs, run/debug control. Parked loads and divides
// complete by injection at D. Redirects, predictor updates, retire records and error events are
// registered (valid in the cycle after the event). A restart pulse of hart h (from the run
// controller's flop) kills h's instructions in D, X, M and W and its divide in that cycle.
// Handshakes: insn_pop_o pops a head in the cycle it is issued; lsu_req valid/ready in X (not
// ready: the instruction is replayed); every lsu_rsp (two cycles after acceptance) is answered by
// lsu_commit in the same cycle; lsu_cpl valid/ready. Response slot: with lsu_req_slot_o a load
// predicted to read a TCM has no instruction behind it (D issues and injects nothing in its X
// cycle); an lsu_rsp with lsu_rsp_next_i holds it in W for a second lsu_rsp one cycle later.
// Run control and debug per hart as in the compute pipeline chapter of the documentation.
// With Cfg.zihpm each hart has its performance-monitor counters (idscp_cp_hpm), fed by the event
// taps of the front end, the load-store unit, the units outside the core (hpm_*_i, registered
// at their sources) and of this pipeline (registered here), and seen through its window of the
// compute-core register block. With Cfg.clock_gating each register file and the divider's
// datapath are clocked through clock gates (compute pipeline chapter, section Clock gating).
// With Cfg.rtm (redundant-thread pairs of the recovery unit) the trailing hart of a pair in
// redundant mode sends no request to the load-store unit from X, takes its interrupts, load and
// CSR values and faults in W from the pair's registered flags (its dependants of a CSR read
// that the queue supplies wait for W in D, as a load's), and its WFI does not sleep; the
// leading hart's register file takes the trailing hart's restore writes and its CSRs are loaded
// from the trailing hart's by a rollback.
`include "idscp_assert.svh"

module idscp_cp_top
  import idscp_pkg::*;
  import idscp_riscv_pkg::*;
  import idscp_cmp_pkg::*;
  import idscp_cp_pkg::*;
#(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain,
    localparam int unsigned N = Cfg.num_cmp_harts
) (
    // Clock and reset; scan-test enable of the clock gates (Cfg.clock_gating)
    input  logic                                                     clk_i,
    input  logic                                                     rst_ni,
    input  logic                                                     test_en_i = 1'b0,
    // Front end
    input  logic         [          N-1:0]                           insn_valid_i,
    input  fe_insn_t     [          N-1:0]                           insn_i,
    output logic         [          N-1:0]                           insn_pop_o,
    output logic         [          N-1:0]                           fetch_en_o,
    output fe_redirect_t                                             redirect_x_o,
    output fe_redirect_t                                             redirect_w_o,
    output fe_update_t                                               update_o,
    input  logic         [          N-1:0]                           fe_idle_i,
    // Load-store unit
    output logic                                                     lsu_req_valid_o,
    input  logic                                                     lsu_req_ready_i,
    output lsu_req_t                                                 lsu_req_o,
    output logic                                                     lsu_req_slot_o,
    input  logic                                                     lsu_rsp_valid_i,
    input  lsu_rsp_t                                                 lsu_rsp_i,
    input  logic                                                     lsu_rsp_next_i,
    output logic                                                     lsu_commit_valid_o,
    output lsu_commit_t                                              lsu_commit_o,
    input  logic                                                     lsu_cpl_valid_i,
    output logic                                                     lsu_cpl_ready_o,
    input  lsu_cpl_t                                                 lsu_cpl_i,
    output logic         [          N-1:0]                           lsu_flush_o,
    input  logic         [          N-1:0]                           lsu_idle_i,
    // Run control
    input  rc_ctrl_t     [          N-1:0]                           rc_ctrl_i,
    output rc_status_t   [          N-1:0]                           rc_status_o,
    // Interrupts and time
    input  hart_irq_t    [          N-1:0]                           irq_i,
    input  logic         [           63:0]                           mtime_i,
    // Debug
    input  dbg_req_t     [          N-1:0]                           dbg_req_i,
    output dbg_rsp_t     [          N-1:0]                           dbg_rsp_o,
    input  dbg_trigger_t [NumTriggers-1:0][                   N-1:0] dbg_trig_i,
    // Retire, errors, error injection
    output retire_t                                                  retire_o,
    output err_event_t                                               err_o,
    input  inj_ctrl_t    [          N-1:0]                           rf_inj_i,
    output logic         [          N-1:0]                           rf_inj_done_o,
    // Reservation clear on a trap, one-cycle pulse per hart
    output logic         [          N-1:0]                           resv_clear_o,
    // Compute-core register block (private segment; Cfg.recovery or Cfg.zihpm)
    input  logic                                                     reg_req_valid_i,
    output logic                                                     reg_req_ready_o,
    input  rb_req_t                                                  reg_req_i,
    output logic                                                     reg_rsp_valid_o,
    output rb_rsp_t                                                  reg_rsp_o,
    // Performance-monitor event taps per hart (Cfg.zihpm), registered at their units
    input  fe_hpm_t      [          N-1:0]                           hpm_fe_i,
    input  dc_hpm_t      [          N-1:0]                           hpm_dc_i,
    input  logic                                                     hpm_dc_sb_full_i,
    input  hpm_ext_t     [          N-1:0]                           hpm_ext_i,
    // Recovery unit (Cfg.recovery): watchdog stage-1 time-out levels, the rollback kill of each
    // hart (into the load-store unit's restart input), and the store buffer's held stores
    input  logic         [          N-1:0]                           wdt_timeout_i = '0,
    output logic         [          N-1:0]                           rcv_kill_o,
    output logic         [          N-1:0]                           rcv_hold_o,
    output logic         [          N-1:0]                           rcv_busy_o,
    input  logic                                                     rcv_st_valid_i = 1'b0,
    input  rcv_st_t                                                  rcv_st_i = '0,
    output logic                                                     rcv_rel_valid_o,
    output rcv_st_t                                                  rcv_rel_o,
    input  logic                                                     rcv_rel_ready_i = 1'b0,
    input  rcv_ld_t                                                  rcv_ld_i = '0,
    output logic                                                     rcv_ld_overlap_o,
    // Error injection into the recovery unit's arrays (Cfg.recovery; the input defaults to
    // disarmed): [h][InjRcvLog] the log, [h][InjRcvCkpt] the checkpoint file, [h][InjRcvCsr] the
    // checkpoint CSR words of hart h + 1, done pulses
    input  inj_ctrl_t    [          N-1:0][idscp_pkg::NumInjRcv-1:0] rcv_inj_i = '0,
    output logic         [          N-1:0][idscp_pkg::NumInjRcv-1:0] rcv_inj_done_o,
    // Memory self-test of the recovery unit's arrays (Cfg.mbist with Cfg.recovery; the input
    // defaults to idle): the checkpoint file of hart h + 1 at 2h, its log at 2h + 1
    input  mbist_req_t                                               bist_req_i = '0,
    output mbist_rsp_t   [        2*N-1:0]                           bist_rsp_o,
    // Redundant-thread mode (Cfg.rtm): context-queue pops of a leading hart park (load-store unit)
    output logic         [          N-1:0]                           rtm_pop_hold_o
);

  `IDSCP_STATIC_ASSERT(g_cfg_check, idscp_cfg_pkg::cfg_check(Cfg), "idscp_cp_top: illegal Cfg")
  `IDSCP_STATIC_ASSERT(g_harts_check, N <= (1 << HartIdxW), "idscp_cp_top: too many harts")

  // ------------------------------------------------------------------ pipeline registers
  localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1;

  dx_t x_q;
  dx_t x_d;
  dx_t x_pl_q;
  logic x_valid_q;
  ex_t m_q;
  ex_t m_d;
  ex_t m_pl_q;
  logic m_valid_q;
  logic m_wait_q;
  ex_t w_q;
  ex_t w_d;
  ex_t w_pl_q;
  logic w_valid_q;
  logic w_wait_q;
  logic [IdxW-1:0] x_h;
  logic [IdxW-1:0] m_h;
  logic [IdxW-1:0] w_h;

  // ------------------------------------------------------------------ per-hart wiring
  reg_idx_t [N-1:0] rs1_addr;
  reg_idx_t [N-1:0] rs2_addr;
  reg_idx_t [N-1:0] rf_raddr_a;
  word_t [N-1:0] rs1_data;
  word_t [N-1:0] rs2_data;
  logic [N-1:0] rs1_perr;
  logic [N-1:0] rs2_perr;
  logic [N-1:0] rf_we;
  logic [N-1:0] rf_cg_en;
  reg_idx_t [N-1:0] rf_waddr;
  word_t [N-1:0] rf_wdata;
  logic [N-1:0] can_issue;
  logic [N-1:0] issue_ok;
  logic [N-1:0] kill_issue;
  logic [N-1:0] w_flush;
  logic [N-1:0] restart;
  logic [N-1:0] hart_kill;
  logic [N-1:0] cpl_drop;
  logic [N-1:0] cpl_here;
  logic [N-1:0] cpl_take;
  logic [N-1:0] inflight;
  logic [N-1:0] div_busy_h;
  logic [N-1:0] parked;
  logic [N-1:0] unpark;
  logic [N-1:0] stepping;
  logic [N-1:0] ebreakm;
  logic [N-1:0] wake;
  logic [N-1:0] irq_pending;
  logic [4:0] irq_cause[N];
  addr_t [N-1:0] mtvec;
  addr_t [N-1:0] mepc;
  word_t [N-1:0] csr_rdata;
  logic [N-1:0] csr_known;
  logic [N-1:0] redir_req;
  addr_t [N-1:0] redir_pc;
  logic [N-1:0] redir_gnt;
  logic [N-1:0] csr_clear;
  logic [N-1:0] walk_we;
  reg_idx_t [N-1:0] walk_addr;
  logic [N-1:0] acc_active;
  logic [11:0] acc_addr[N];
  logic [N-1:0] acc_gpr_we;
  logic [N-1:0] acc_csr_we;
  word_t [N-1:0] acc_wdata;

  // ------------------------------------------------------------------ X, M, W wiring
  logic x_redirect;
  logic x_slot;
  logic w_hold;
  addr_t x_redirect_pc;
  fe_update_t x_update;
  word_t op_a;
  word_t op_b;
  logic div_start;
  logic div_busy;
  hart_idx_t div_owner;
  logic div_done;
  word_t div_result;
  logic div_take;
  word_t mul_result;
  dbg_trigger_t [NumTriggers-1:0] x_trig;
  logic inject;
  dx_t inject_dx;
  logic w_rf_we;
  word_t w_rf_wdata;
  logic w_csr_we;
  logic w_trap;
  logic w_trap_irq;
  logic [4:0] w_trap_cause;
  word_t w_trap_tval;
  logic w_mret;
  logic w_instret;
  logic w_flush_any;
  logic w_redirect;
  addr_t w_redirect_pc;
  logic w_park;
  logic w_sleep;
  logic w_error;
  logic w_mis_take;
  logic w_dbg_halt;
  logic [2:0] w_dbg_cause;
  logic w_done;
  addr_t w_next_pc;
  logic w_div_commit;
  retire_t retire_d;
  retire_t retire_q;
  logic retire_amo_d;
  logic retire_amo_q;
  amo_op_e retire_amo_op_q;
  err_event_t err_d;
  err_event_t err_q;
  fe_redirect_t redirect_x_d;
  fe_redirect_t redirect_x_q;
  fe_redirect_t redirect_w_d;
  fe_redirect_t redirect_w_q;
  fe_update_t update_d;
  fe_update_t update_q;
  logic [N-1:0] resv_clear_d;
  logic [N-1:0] resv_clear_q;

  // ------------------------------------------------------------------ performance monitors
  logic [N-1:0] hpm_hazard;
  logic [N-1:0] hpm_mem_wait;
  word_t [N-1:0] hpm_csr_rdata;
  logic [N-1:0] hpm_csr_hit;
  logic [N-1:0] hpm_lcofi;
  logic [N-1:0] hpm_win_we;
  logic [HpmIdxW-1:0] hpm_win_idx;
  word_t hpm_win_wdata;
  logic [3:0] hpm_win_strb;
  word_t [N-1:0] hpm_win_rdata;
  logic [N-1:0] hpm_win_error;

  // ------------------------------------------------------------------ recovery unit wiring
  logic [N-1:0] rcv_active;
  logic [N-1:0] rcv_kill;
  logic [N-1:0] rcv_stall;
  logic [N-1:0] rcv_restoring;
  logic [N-1:0] rcv_stop;
  logic [N-1:0] rcv_hold_halt;
  logic [N-1:0] rcv_rf_we;
  reg_idx_t [N-1:0] rcv_rf_waddr;
  word_t [N-1:0] rcv_rf_wdata;
  logic [N-1:0] rcv_redir_req;
  addr_t [N-1:0] rcv_redir_pc;
  logic rcv_rec_valid;
  retire_t rcv_rec;
  logic rcv_rec_take;
  err_event_t rcv_ev;
  logic rcv_ev_take;
  logic rcv_win_re;
  logic rcv_win_we;
  logic [10:0] rcv_win_addr;
  word_t rcv_win_wdata;
  logic [3:0] rcv_win_strb;
  word_t rcv_win_rdata;
  logic rcv_win_error;
  logic [N-1:0] rcv_perr_ok;

  // ------------------------------------------------------------------ redundant-thread wiring
  logic [N-1:0] rtm_trail;
  idscp_rcv_pkg::rtm_wflag_t [N-1:0] rtm_wflag;
  idscp_rcv_pkg::rtm_wflag_t w_flag;
  logic [N-1:0] rtm_csr_load;
  csr_ckpt_t [N-1:0] csr_ckpt;
  // Checkpoint CSRs: a write of a hart's writable CSRs, and the recovery unit's restore write
  logic [N-1:0][idscp_rcv_pkg::CkptCsrWords-1:0] csr_chg;
  logic [N-1:0] rcv_csr_we;
  csr_ckpt_t [N-1:0] rcv_csr;
  logic t_w;
  logic w_mis;
  logic w_irq_pending;
  logic [4:0] w_irq_cause;
  logic xs_req_valid;
  logic xs_slot;
  ex_t w_in;
  logic w_rsp_valid;
  lsu_rsp_t w_rsp;
  logic w_commit_valid;

  // ------------------------------------------------------------------ flush and kill
  always_comb begin
    w_flush = '0;
    if (w_flush_any) begin
      w_flush[w_h] = 1'b1;
    end
  end

  // A restart pulse kills every instruction of its hart, W included (it does not commit), and
  // the hart's divide; requests already accepted are answered with commit = 0.
  for (genvar h = 0; h < N; h++) begin : g_restart
    assign restart[h] = rc_ctrl_i[h].restart;
  end

  assign hart_kill = w_flush | restart | rcv_kill;

  always_comb begin
    kill_issue = hart_kill;
    if (x_redirect && !hart_kill[x_h]) begin
      kill_issue[x_h] = 1'b1;
    end
  end

  assign lsu_flush_o = w_flush;

  // A hart is not issued in the cycle its registered redirect is presented: the front end drops
  // that hart's fetched instructions at the end of that cycle.
  // The recovery unit stops a hart's issue while its buffer is nearly full, and every hart's
  // issue for a cycle while a rollback record waits for a free retire cycle.
  always_comb begin
    issue_ok = can_issue & ~rcv_stall & ~{N{rcv_rec_valid}};
    for (int unsigned h = 0; h < N; h++) begin
      if ((redirect_x_q.valid && (redirect_x_q.hart == hart_id_t'(h + 1))) ||
          (redirect_w_q.valid && (redirect_w_q.hart == hart_id_t'(h + 1)))) begin
        issue_ok[h] = 1'b0;
      end
    end
  end

  always_comb begin
    for (int unsigned h = 0; h < N; h++) begin
      inflight[h] = (x_q.valid && (x_q.hidx == hart_idx_t'(h))) ||
                    (m_q.valid && (m_q.hidx == hart_idx_t'(h))) ||
                    (w_q.valid && (w_q.hidx == hart_idx_t'(h)));
      div_busy_h[h] = (div_busy && (div_owner == hart_idx_t'(h))) ||
                      (x_q.valid && !x_q.cpl && x_q.dec.is_div &&
                       (x_q.hidx == hart_idx_t'(h))) ||
                      (m_q.valid && m_q.is_div && (m_q.hidx == hart_idx_t'(h))) ||
                      (w_q.valid && w_q.is_div && (w_q.hidx == hart_idx_t'(h)));
    end
  end

  // ------------------------------------------------------------------ D
  idscp_cp_issue #(
      .NumHarts(N),
      .ZbEn    (Cfg.zb_ext),
      .HpmEn   (Cfg.zihpm),
      .CboEn   (Cfg.wb_dcache),
      .RtmEn   (Cfg.rtm)
  ) u_issue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .insn_valid_i(insn_valid_i),
      .insn_i      (insn_i),
      .insn_pop_o  (insn_pop_o),
      .can_issue_i (issue_ok & ~{N{x_slot}}),
      .kill_i      (kill_issue),
      .x_i         (x_q),
      .m_i         (m_q),
      .w_i         (w_q),
      .lsu_ready_i (lsu_req_ready_i),
      .div_busy_i  (div_busy),
      .w_hold_i    (w_hold),
      .lvq_hart_i  (rtm_trail),
      .rs1_addr_o  (rs1_addr),
      .rs2_addr_o  (rs2_addr),
      .rs1_data_i  (rs1_data),
      .rs2_data_i  (rs2_data),
      .rs1_perr_i  (rs1_perr),
      .rs2_perr_i  (rs2_perr),
      .wb_we_i     (w_rf_we),
      .wb_hidx_i   (w_q.hidx),
      .wb_rd_i     (w_q.rd),
      .wb_data_i   (w_rf_wdata),
      .inject_i    (inject),
      .inject_dx_i (inject_dx),
      .x_o         (x_d),
      .hazard_o    (hpm_hazard),
      .mem_wait_o  (hpm_mem_wait)
  );

  // ------------------------------------------------------------------ X
  always_comb begin
    for (int unsigned t = 0; t < NumTriggers; t++) begin
      x_trig[t] = dbg_trig_i[t][x_h];
    end
  end

  idscp_cp_xstage #(
      .ZbEn(Cfg.zb_ext)
  ) u_xstage (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .x_i            (x_q),
      .m_i            (m_q),
      .w_i            (w_q),
      .kill_i         (hart_kill[x_h]),
      .csr_rdata_i    (csr_rdata[x_h]),
      .trig_i         (x_trig),
      .lsu_req_valid_o(xs_req_valid),
      .lsu_req_ready_i(lsu_req_ready_i || rtm_trail[x_h]),
      .lsu_req_o      (lsu_req_o),
      .redirect_o     (x_redirect),
      .redirect_pc_o  (x_redirect_pc),
      .update_o       (x_update),
      .op_a_o         (op_a),
      .op_b_o         (op_b),
      .div_start_o    (div_start),
      .tcm_slot_o     (xs_slot),
      .m_o            (m_d)
  );

  idscp_cp_mul #(
      .ZbEn(Cfg.zb_ext)
  ) u_mul (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (x_q.valid && x_q.dec.is_mul),
      .op_i    (x_q.dec.mul_op),
      .a_i     (op_a),
      .b_i     (op_b),
      .result_o(mul_result)
  );

  // Divide in X, from the X register's flops: a superset of div_start (the divider's gate).
  logic div_start_pend;
  assign div_start_pend = x_q.valid && x_q.dec.is_div && !x_q.cpl;

  idscp_cp_div #(
      .NumHarts   (N),
      .ClockGating(Cfg.clock_gating)
  ) u_div (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .test_en_i   (test_en_i),
      .start_pend_i(div_start_pend),
      .start_i     (div_start),
      .start_hidx_i(x_q.hidx),
      .op_i        (x_q.dec.div_op),
      .a_i         (op_a),
      .b_i         (op_b),
      .kill_i      (hart_kill),
      .busy_o      (div_busy),
      .owner_o     (div_owner),
      .done_o      (div_done),
      .result_o    (div_result),
      .take_i      (div_take)
  );

  // The trailing hart of a redundant pair performs no data access: its X-stage request is not
  // presented, and it takes no response slot.
  assign lsu_req_valid_o = xs_req_valid && !rtm_trail[x_h];
  assign x_slot = xs_slot && !rtm_trail[x_h];

  // ------------------------------------------------------------------ M
  // A load held in W for its TCM data stays there one more cycle; M is empty behind it (D issued
  // nothing in the load's X cycle).
  always_comb begin
    w_d = m_q;
    w_d.valid = m_q.valid && !hart_kill[m_h];
    if (m_q.is_mul) begin
      w_d.result = mul_result;
    end
    if (w_hold) begin
      w_d = w_q;
    end
  end

  assign lsu_req_slot_o = x_slot;

  // ------------------------------------------------------------------ W
  // The trailing hart in W: its interrupt, fault, load or CSR value and mismatch come from the
  // pair's flags (flops); its own interrupt lines are not used. A fault is presented as the
  // load-store unit's response; the commit answer goes to the load-store unit only for a real
  // response.
  assign t_w = w_q.valid && rtm_trail[w_h];
  assign w_flag = rtm_wflag[w_h];
  assign w_mis = t_w && w_flag.mis;
  assign w_irq_pending = (t_w ? w_flag.irq : irq_pending[w_h]) && !stepping[w_h];
  assign w_irq_cause = t_w ? w_flag.cause : irq_cause[w_h];

  always_comb begin
    w_in = w_q;
    w_rsp_valid = lsu_rsp_valid_i;
    w_rsp = lsu_rsp_i;
    if (t_w) begin
      w_in.lsu_wait = w_flag.fault;
      if (w_flag.csr) begin
        w_in.result = w_flag.value;
      end
      w_rsp_valid  = w_flag.fault;
      w_rsp.hart   = hart_id_t'(w_q.hidx) + hart_id_t'(1);
      w_rsp.status = w_flag.fault ? LSU_FAULT : LSU_DONE;
      w_rsp.rdata  = w_flag.value;
      w_rsp.cause  = idscp_riscv_pkg::exc_cause_e'(w_flag.cause);
    end
  end

  assign lsu_commit_valid_o = w_commit_valid && lsu_rsp_valid_i;

  // The flags' consumption and kind serve the pair itself.
  logic unused_w_flag;
  assign unused_w_flag = ^{w_flag.kind, w_flag.sub, w_flag.pop_lvq, w_flag.pop_scq, w_flag.perf,
                          w_flag.bnd, w_flag.pre};

  idscp_cp_wstage #(
      .CboEn(Cfg.wb_dcache)
  ) u_wstage (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .w_i               (w_in),
      .kill_i            (restart[w_h] || rcv_kill[w_h]),
      .irq_pending_i     (w_irq_pending),
      .irq_cause_i       (w_irq_cause),
      .mis_i             (w_mis),
      .ebreakm_i         (ebreakm[w_h]),
      .mtvec_i           (mtvec[w_h]),
      .mepc_i            (mepc[w_h]),
      .lsu_rsp_valid_i   (w_rsp_valid),
      .lsu_rsp_i         (w_rsp),
      .lsu_rsp_next_i    (lsu_rsp_next_i),
      .hold_o            (w_hold),
      .lsu_commit_valid_o(w_commit_valid),
      .lsu_commit_o      (lsu_commit_o),
      .rf_we_o           (w_rf_we),
      .rf_wdata_o        (w_rf_wdata),
      .csr_we_o          (w_csr_we),
      .trap_o            (w_trap),
      .trap_irq_o        (w_trap_irq),
      .trap_cause_o      (w_trap_cause),
      .trap_tval_o       (w_trap_tval),
      .mret_o            (w_mret),
      .instret_o         (w_instret),
      .flush_o           (w_flush_any),
      .redirect_o        (w_redirect),
      .redirect_pc_o     (w_redirect_pc),
      .park_o            (w_park),
      .sleep_o           (w_sleep),
      .error_o           (w_error),
      .mis_o             (w_mis_take),
      .dbg_halt_o        (w_dbg_halt),
      .dbg_cause_o       (w_dbg_cause),
      .done_o            (w_done),
      .next_pc_o         (w_next_pc),
      .div_commit_o      (w_div_commit),
      .retire_o          (retire_d),
      .err_o             (err_d)
  );

  idscp_cp_cpl #(
      .NumHarts(N)
  ) u_cpl (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .park_i         (w_park),
      .w_i            (w_q),
      .parked_i       (parked),
      .div_start_i    (div_start),
      .x_i            (x_q),
      .div_commit_i   (w_div_commit),
      .div_busy_i     (div_busy),
      .div_done_i     (div_done),
      .div_result_i   (div_result),
      .div_take_o     (div_take),
      .lsu_cpl_valid_i(lsu_cpl_valid_i),
      .lsu_cpl_ready_o(lsu_cpl_ready_o),
      .lsu_cpl_i      (lsu_cpl_i),
      .drop_i         (cpl_drop),
      .hold_i         (x_slot || rcv_rec_valid),
      .cpl_here_o     (cpl_here),
      .cpl_take_o     (cpl_take),
      .inject_o       (inject),
      .inject_dx_o    (inject_dx),
      .unpark_o       (unpark)
  );

  // ------------------------------------------------------------------ W redirect port
  // A W event owns the port; start and resume redirects of idle harts take free cycles, lowest
  // hart first.
  always_comb begin
    redir_gnt = '0;
    redirect_w_d = '0;
    if (w_redirect) begin
      redirect_w_d.valid = 1'b1;
      redirect_w_d.hart = hart_id_t'(w_q.hidx) + hart_id_t'(1);
      redirect_w_d.pc = w_redirect_pc;
    end else begin
      for (int unsigned h = 0; h < N; h++) begin
        if (redir_req[h] && (redir_gnt == '0)) begin
          redir_gnt[h] = 1'b1;
          redirect_w_d.valid = 1'b1;
          redirect_w_d.hart = hart_id_t'(h + 1);
          redirect_w_d.pc = redir_pc[h];
        end
      end
    end
  end

  always_comb begin
    redirect_x_d = '0;
    redirect_x_d.valid = x_redirect && !hart_kill[x_h];
    redirect_x_d.hart = hart_id_t'(x_q.hidx) + hart_id_t'(1);
    redirect_x_d.pc = x_redirect_pc;
    update_d = x_update;
    update_d.valid = x_update.valid && !hart_kill[x_h];
  end

  // A parity error of a hart with checkpointing active is a rollback trigger: the recovery unit
  // reports the rollback instead; its events take the cycles without a parity event.
  err_event_t err_rf;
  always_comb begin
    err_rf = err_d;
    if (rcv_perr_ok[w_h]) begin
      err_rf.valid = 1'b0;
    end
  end
  assign rcv_ev_take  = rcv_ev.valid && !err_rf.valid;

  // The retire record of an AMO is completed after its flops (below).
  assign retire_amo_d = retire_d.mem_valid && (w_q.lsu_op == LSU_AMO);

  // The trap value is registered for the instruction trace only (Cfg.trace); the privilege is
  // machine mode, set after the register.
  retire_t retire_rec_d;

  always_comb begin
    retire_rec_d = retire_d;
    retire_rec_d.priv = '0;
    if (!Cfg.trace) begin
      retire_rec_d.tval = '0;
    end
    if (rcv_rec_take) begin
      retire_rec_d = rcv_rec;
      retire_rec_d.priv = '0;
    end
  end

  // A rollback record takes a cycle without a W record.
  assign rcv_rec_take = rcv_rec_valid && !retire_d.valid;

  // A trap (exception or interrupt) of hart h clears its LR reservation.
  always_comb begin
    for (int unsigned h = 0; h < N; h++) begin
      resv_clear_d[h] = (w_trap && (w_h == IdxW'(h))) ||
                        (rcv_rec_take && (rcv_rec.hart == hart_id_t'(h + 1)));
    end
  end

  // ------------------------------------------------------------------ registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x_valid_q <= 1'b0;
      m_valid_q <= 1'b0;
      m_wait_q <= 1'b0;
      w_valid_q <= 1'b0;
      w_wait_q <= 1'b0;
      redirect_x_q <= '0;
      redirect_w_q <= '0;
      update_q <= '0;
      retire_q <= '0;
      retire_amo_q <= 1'b0;
      err_q <= '0;
      resv_clear_q <= '0;
    end else begin
      x_valid_q <= x_d.valid;
      m_valid_q <= m_d.valid;
      m_wait_q <= m_d.lsu_wait && !rtm_trail[x_h];
      w_valid_q <= w_d.valid;
      w_wait_q <= w_d.lsu_wait;
      redirect_x_q <= redirect_x_d;
      redirect_w_q <= redirect_w_d;
      update_q <= update_d;
      retire_q <= retire_rec_d;
      retire_amo_q <= retire_amo_d;
      err_q <= (Cfg.recovery && !err_rf.valid) ? rcv_ev : err_rf;
      resv_clear_q <= resv_clear_d;
    end
  end

  assign redirect_x_o = redirect_x_q;
  assign redirect_w_o = redirect_w_q;
  assign update_o = update_q;
  assign err_o = err_q;
  assign resv_clear_o = resv_clear_q;

  always_ff @(posedge clk_i) begin
    if (retire_d.valid) begin
      retire_amo_op_q <= w_q.amo;
    end
  end

  // The retire record of an AMO carries the value written: the AMO function of the old word
  // (rd_wdata) and the operand, computed from the registered record, off the W-stage paths.
  always_comb begin
    retire_o = retire_q;
    retire_o.priv = idscp_riscv_pkg::PRIV_M;
    if (retire_amo_q) begin
      retire_o.mem_wdata = amo_apply(retire_amo_op_q, retire_q.rd_wdata, retire_q.mem_wdata);
    end
  end

  // Stage payloads: datapath, written when the stage receives an instruction or a pending LSU
  // response.
  always_ff @(posedge clk_i) begin
    if (x_d.valid) begin
      x_pl_q <= x_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m_d.valid || m_d.lsu_wait) begin
      m_pl_q <= m_d;
    end
    if (w_d.valid || w_d.lsu_wait) begin
      w_pl_q <= w_d;
    end
  end

  always_comb begin
    x_q = x_pl_q;
    x_q.valid = x_valid_q;
    m_q = m_pl_q;
    m_q.valid = m_valid_q;
    m_q.lsu_wait = m_wait_q;
    w_q = w_pl_q;
    w_q.valid = w_valid_q;
    w_q.lsu_wait = w_wait_q;
  end

  assign x_h = x_q.hidx[IdxW-1:0];
  assign m_h = m_q.hidx[IdxW-1:0];
  assign w_h = w_q.hidx[IdxW-1:0];

  // ------------------------------------------------------------------ per-hart units
  for (genvar h = 0; h < N; h++) begin : g_hart
    localparam hart_id_t HartId = hart_id_t'(h + 1);
    // The hart whose CSRs a redundant-thread rollback loads: the trailing hart of the pair.
    localparam int unsigned CsrPeer = (((h % 2) == 0) && (h + 1 < N)) ? h + 1 : h;
    logic w_here;
    logic csr_we;
    logic [11:0] csr_raddr;

    assign w_here = (w_q.hidx == hart_idx_t'(h));
    assign rf_raddr_a[h] = acc_active[h] ? acc_addr[h][RegIdxW-1:0] : rs1_addr[h];

    // Write port: reset walk, the recovery unit's restore, then W, then the debug access port
    // (never at the same time).
    always_comb begin
      rf_we[h] = 1'b0;
      rf_waddr[h] = '0;
      rf_wdata[h] = '0;
      if (walk_we[h]) begin
        rf_we[h] = 1'b1;
        rf_waddr[h] = walk_addr[h];
      end else if (rcv_rf_we[h]) begin
        rf_we[h] = 1'b1;
        rf_waddr[h] = rcv_rf_waddr[h];
        rf_wdata[h] = rcv_rf_wdata[h];
      end else if (w_rf_we && w_here) begin
        rf_we[h] = 1'b1;
        rf_waddr[h] = w_q.rd;
        rf_wdata[h] = w_rf_wdata;
      end else if (acc_gpr_we[h]) begin
        rf_we[h] = 1'b1;
        rf_waddr[h] = acc_addr[h][RegIdxW-1:0];
        rf_wdata[h] = acc_wdata[h];
      end
    end

    // Clock gate of the register file: every source of the write port, taken at its flops
    // before the late qualifiers (W's commit decision, the access's legality): the walk, the
    // recovery unit's restore write, a live W instruction of the hart, an abstract access.
    if (Cfg.clock_gating) begin : g_rf_cg
      assign rf_cg_en[h] = walk_we[h] || rcv_rf_we[h] || (w_valid_q && w_here) || acc_active[h];
    end else begin : g_no_rf_cg
      assign rf_cg_en[h] = 1'b1;
    end

    // Error injection into the hart's next register write (W, reset walk or debug access): the
    // register file flips the codeword and pulses done in the write's cycle.
    idscp_cp_regfile #(
        .ClockGating(Cfg.clock_gating)
    ) u_rf (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .cg_en_i   (rf_cg_en[h]),
        .test_en_i (test_en_i),
        .raddr_a_i (rf_raddr_a[h]),
        .rdata_a_o (rs1_data[h]),
        .perr_a_o  (rs1_perr[h]),
        .raddr_b_i (rs2_addr[h]),
        .rdata_b_o (rs2_data[h]),
        .perr_b_o  (rs2_perr[h]),
        .we_i      (rf_we[h]),
        .waddr_i   (rf_waddr[h]),
        .wdata_i   (rf_wdata[h]),
        .inj_i     (rf_inj_i[h]),
        .inj_done_o(rf_inj_done_o[h])
    );

    assign csr_we = (w_csr_we && w_here) || acc_csr_we[h];
    assign csr_raddr = acc_active[h] ? acc_addr[h] : x_q.dec.csr_addr;

    idscp_cp_csr #(
        .HartId(HartId),
        .ZbEn  (Cfg.zb_ext),
        .HpmEn (Cfg.zihpm)
    ) u_csr (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .clear_i      (csr_clear[h]),
        .load_i       (rtm_csr_load[h]),
        .load_csr_i   (csr_ckpt[CsrPeer]),
        .ckpt_o       (csr_ckpt[h]),
        .rs_we_i      (rcv_csr_we[h]),
        .rs_csr_i     (rcv_csr[h]),
        .ckpt_chg_o   (csr_chg[h]),
        .irq_i        (irq_i[h]),
        .mtime_i      (mtime_i),
        .raddr_i      (csr_raddr),
        .rdata_o      (csr_rdata[h]),
        .known_o      (csr_known[h]),
        .we_i         (csr_we),
        .waddr_i      (acc_csr_we[h] ? acc_addr[h] : w_q.csr_addr),
        .wdata_i      (acc_csr_we[h] ? acc_wdata[h] : w_q.csr_wdata),
        .trap_i       (w_trap && w_here),
        .trap_irq_i   (w_trap_irq),
        .trap_cause_i (w_trap_cause),
        .trap_epc_i   (w_q.pc),
        .trap_tval_i  (w_trap_tval),
        .mret_i       (w_mret && w_here),
        .instret_i    (w_instret && w_here),
        .mtvec_o      (mtvec[h]),
        .mepc_o       (mepc[h]),
        .irq_pending_o(irq_pending[h]),
        .irq_cause_o  (irq_cause[h]),
        .wake_o       (wake[h]),
        .hpm_rdata_i  (hpm_csr_rdata[h]),
        .hpm_hit_i    (hpm_csr_hit[h]),
        .hpm_lcofi_i  (hpm_lcofi[h])
    );

    // Performance monitors: the pipeline's own taps are registered here (hazard and memory
    // wait from D, the mispredict from the registered predictor update), the others at their
    // units, so that every event reaches the counter module one cycle after its own cycle.
    if (Cfg.zihpm) begin : g_hpm
      logic hazard_q;
      logic mem_wait_q;
      hpm_ev_t ev;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          hazard_q   <= 1'b0;
          mem_wait_q <= 1'b0;
        end else begin
          hazard_q   <= hpm_hazard[h];
          mem_wait_q <= hpm_mem_wait[h];
        end
      end

      always_comb begin
        ev = '0;
        ev.ic_access = hpm_fe_i[h].ic_access;
        ev.ic_miss = hpm_fe_i[h].ic_miss;
        ev.fb_empty = hpm_fe_i[h].fb_empty;
        ev.dc_access = hpm_dc_i[h].access;
        ev.dc_miss = hpm_dc_i[h].miss;
        ev.mshr_full = hpm_dc_i[h].mshr_wait;
        ev.sb_full = mem_wait_q && hpm_dc_sb_full_i;
        ev.mispredict = update_q.valid && update_q.mispredict && (update_q.hart == HartId);
        ev.hazard = hazard_q;
        ev.tcm_loss = 2'(hpm_ext_i[h].tcm_fetch_loss) + 2'(hpm_ext_i[h].tcm_data_loss);
        ev.fp_wait = hpm_ext_i[h].fp_wait;
        ev.corrected = hpm_ext_i[h].corrected;
      end

      idscp_cp_hpm u_hpm (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .clear_i    (csr_clear[h]),
          .ev_i       (ev),
          .instret_i  (w_instret && w_here),
          .csr_raddr_i(csr_raddr),
          .csr_rdata_o(hpm_csr_rdata[h]),
          .csr_hit_o  (hpm_csr_hit[h]),
          .csr_we_i   (csr_we),
          .csr_waddr_i(acc_csr_we[h] ? acc_addr[h] : w_q.csr_addr),
          .csr_wdata_i(acc_csr_we[h] ? acc_wdata[h] : w_q.csr_wdata),
          .win_we_i   (hpm_win_we[h]),
          .win_idx_i  (hpm_win_idx),
          .win_wdata_i(hpm_win_wdata),
          .win_strb_i (hpm_win_strb),
          .win_rdata_o(hpm_win_rdata[h]),
          .win_error_o(hpm_win_error[h]),
          .lcofi_o    (hpm_lcofi[h])
      );
    end else begin : g_no_hpm
      assign hpm_csr_rdata[h] = '0;
      assign hpm_csr_hit[h] = 1'b0;
      assign hpm_lcofi[h] = 1'b0;
      assign hpm_win_rdata[h] = '0;
      assign hpm_win_error[h] = 1'b1;
    end

    idscp_cp_hart_ctrl u_ctrl (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .rc_ctrl_i      (rc_ctrl_i[h]),
        .rc_status_o    (rc_status_o[h]),
        .dbg_req_i      (dbg_req_i[h]),
        .dbg_rsp_o      (dbg_rsp_o[h]),
        .inflight_i     (inflight[h]),
        .div_busy_i     (div_busy_h[h]),
        .fe_idle_i      (fe_idle_i[h]),
        .lsu_idle_i     (lsu_idle_i[h]),
        .wake_i         (wake[h]),
        .issued_i       (insn_pop_o[h]),
        .w_park_i       (w_park && w_here),
        .w_sleep_i      (w_sleep && w_here && !rtm_trail[h]),
        .w_error_i      ((w_error && w_here && !rcv_perr_ok[h]) || rcv_stop[h]),
        .w_dbg_halt_i   (w_dbg_halt && w_here),
        .w_dbg_cause_i  (w_dbg_cause),
        .w_pc_i         (w_q.pc),
        .w_done_i       (w_done && w_here),
        .w_next_pc_i    (w_next_pc),
        .unpark_i       (unpark[h]),
        .cpl_here_i     (cpl_here[h]),
        .cpl_take_i     (cpl_take[h]),
        .cpl_drop_o     (cpl_drop[h]),
        .can_issue_o    (can_issue[h]),
        .fetch_en_o     (fetch_en_o[h]),
        .stepping_o     (stepping[h]),
        .ebreakm_o      (ebreakm[h]),
        .redir_req_o    (redir_req[h]),
        .redir_pc_o     (redir_pc[h]),
        .redir_gnt_i    (redir_gnt[h]),
        .csr_clear_o    (csr_clear[h]),
        .walk_we_o      (walk_we[h]),
        .walk_addr_o    (walk_addr[h]),
        .acc_active_o   (acc_active[h]),
        .acc_addr_o     (acc_addr[h]),
        .acc_gpr_we_o   (acc_gpr_we[h]),
        .acc_csr_we_o   (acc_csr_we[h]),
        .acc_wdata_o    (acc_wdata[h]),
        .acc_gpr_rdata_i(rs1_data[h]),
        .acc_csr_rdata_i(csr_rdata[h]),
        .acc_csr_known_i(csr_known[h]),
        .rcv_kill_i     (rcv_kill[h]),
        .rcv_busy_i     (rcv_restoring[h]),
        .rcv_hold_halt_i(rcv_hold_halt[h]),
        .rcv_redir_req_i(rcv_redir_req[h]),
        .rcv_redir_pc_i (rcv_redir_pc[h])
    );

    assign parked[h] = rc_status_o[h].parked;
  end

  // ------------------------------------------------------------------ assertions
  `IDSCP_ASSERT_ONEHOT0(RedirGntOneHot0, redir_gnt, clk_i, rst_ni)
  `IDSCP_ASSERT_ONEHOT0(FlushOneHot0, w_flush, clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(XValidKnown, x_q.valid, clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(OutputsKnown, {insn_pop_o, fetch_en_o, lsu_req_valid_o, lsu_cpl_ready_o,
                                     redirect_x_o.valid, redirect_w_o.valid, retire_o.valid},
                      clk_i, rst_ni)
  `IDSCP_ASSERT(CommitAnswersRsp, lsu_commit_valid_o == lsu_rsp_valid_i, clk_i, rst_ni)
  // The slot behind a held load is empty.
  `IDSCP_ASSERT(HoldBehindEmpty, w_hold |-> !m_q.valid && !m_q.lsu_wait, clk_i, rst_ni)
  `IDSCP_ASSERT(SlotNoIssue, x_slot |-> (insn_pop_o == '0) && !inject, clk_i, rst_ni)
  `IDSCP_ASSERT(OneWritePerHart, !(walk_we != '0 && w_rf_we && walk_we[w_h]), clk_i, rst_ni)

  // Without performance monitors the window port is idle and no tap is used.
  if (!Cfg.zihpm) begin : g_no_hpm_taps
    assign hpm_win_we = '0;
    assign hpm_win_idx = '0;
    assign hpm_win_wdata = '0;
    assign hpm_win_strb = '0;
    logic unused_hpm;
    assign unused_hpm = ^{hpm_fe_i, hpm_dc_i, hpm_dc_sb_full_i, hpm_ext_i, hpm_hazard,
                          hpm_mem_wait, hpm_win_rdata, hpm_win_error, hpm_win_we, hpm_win_idx,
                          hpm_win_wdata, hpm_win_strb};
  end

  // ------------------------------------------------------------------ compute-core registers
  // The block exists only with one of its features (idscp_regmap_pkg::rb_block_present); without
  // them the fabric never routes a request here.
  if (Cfg.recovery || Cfg.zihpm) begin : g_regs
    logic rcv_re;
    logic rcv_we;
    logic [10:0] rcv_addr;
    word_t rcv_wdata;
    logic [3:0] rcv_strb;
    word_t rcv_rdata;
    logic rcv_error;
    logic hpm_re;
    logic hpm_we;
    logic [10:0] hpm_addr;
    word_t hpm_wdata;
    logic [3:0] hpm_strb;
    word_t hpm_rdata;
    logic hpm_error;

    idscp_cp_regs #(
        .Cfg(Cfg)
    ) u_regs (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .rb_req_valid_i(reg_req_valid_i),
        .rb_req_ready_o(reg_req_ready_o),
        .rb_req_i      (reg_req_i),
        .rb_rsp_valid_o(reg_rsp_valid_o),
        .rb_rsp_o      (reg_rsp_o),
        .rcv_re_o      (rcv_re),
        .rcv_we_o      (rcv_we),
        .rcv_addr_o    (rcv_addr),
        .rcv_wdata_o   (rcv_wdata),
        .rcv_strb_o    (rcv_strb),
        .rcv_rdata_i   (rcv_rdata),
        .rcv_error_i   (rcv_error),
        .hpm_re_o      (hpm_re),
        .hpm_we_o      (hpm_we),
        .hpm_addr_o    (hpm_addr),
        .hpm_wdata_o   (hpm_wdata),
        .hpm_strb_o    (hpm_strb),
        .hpm_rdata_i   (hpm_rdata),
        .hpm_error_i   (hpm_error)
    );

    // Recovery window: the recovery unit's registers (g_rcv).
    assign rcv_win_re = rcv_re;
    assign rcv_win_we = rcv_we;
    assign rcv_win_addr = rcv_addr;
    assign rcv_win_wdata = rcv_wdata;
    assign rcv_win_strb = rcv_strb;
    assign rcv_rdata = rcv_win_rdata;
    assign rcv_error = rcv_win_error;
    // Performance-monitor windows: hart h (1..N) at window offset 0x100 * (h - 1), word index
    // in offset bits [7:2]; the windows of harts above N answer with error. The read is a
    // multiplexer of the harts' window views, registered by the responder.
    if (Cfg.zihpm) begin : g_hpm_win
      localparam int unsigned WinHartLsb = 8;
      localparam int unsigned WinHartW = 3;
      logic [WinHartW-1:0] win_hart;

      assign win_hart = hpm_addr[WinHartLsb+:WinHartW];
      assign hpm_win_idx = hpm_addr[2+:HpmIdxW];
      assign hpm_win_wdata = hpm_wdata;
      assign hpm_win_strb = hpm_strb;
      for (genvar h = 0; h < N; h++) begin : g_we
        assign hpm_win_we[h] = hpm_we && (win_hart == WinHartW'(h));
      end

      always_comb begin
        hpm_rdata = '0;
        hpm_error = 1'b1;
        for (int unsigned h = 0; h < N; h++) begin
          if (win_hart == WinHartW'(h)) begin
            hpm_rdata = hpm_win_rdata[h];
            hpm_error = hpm_win_error[h];
          end
        end
      end

      logic unused_hpm_win;
      assign unused_hpm_win = ^{hpm_re, hpm_addr[1:0]};
      `IDSCP_ASSERT_ONEHOT0(a_hpm_win_we_onehot0, hpm_win_we, clk_i, rst_ni)
    end else begin : g_no_hpm_win
      assign hpm_rdata = '0;
      assign hpm_error = 1'b1;
      logic unused_hpm_win;
      assign unused_hpm_win = ^{hpm_re, hpm_we, hpm_addr, hpm_wdata, hpm_strb};
    end
  end else begin : g_no_regs
    assign reg_req_ready_o = 1'b1;
    assign reg_rsp_valid_o = 1'b0;
    assign reg_rsp_o = '0;
    logic unused_reg_req;
    assign unused_reg_req = ^{reg_req_valid_i, reg_req_i};
  end

  // Without the register block the recovery window has no requester.
  if (!(Cfg.recovery || Cfg.zihpm)) begin : g_no_rcv_window
    assign rcv_win_re = 1'b0;
    assign rcv_win_we = 1'b0;
    assign rcv_win_addr = '0;
    assign rcv_win_wdata = '0;
    assign rcv_win_strb = '0;
    logic unused_rcv_window;
    assign unused_rcv_window = ^{rcv_win_rdata, rcv_win_error};
  end

  // ------------------------------------------------------------------ recovery unit
  if (Cfg.recovery) begin : g_rcv
    // The recovery unit's copy of the writable CSRs has the CSR file's checkpoint layout.
    `IDSCP_STATIC_ASSERT(g_csr_ckpt_check, $bits(csr_ckpt_t) == $bits(idscp_rcv_pkg::rcv_csr_t),
                         "idscp_cp_top: rcv_csr_t must have the layout of csr_ckpt_t")
    logic [N-1:0] quiesce;
    logic [N-1:0] halted;
    logic [N-1:0] rec;
    logic [N-1:0] park;
    logic [N-1:0] perr;
    logic [N-1:0] cmd;
    logic [N-1:0] log_we;
    logic [N-1:0][4:0] walk_row;
    logic rec_end;
    logic fast_page;
    logic [N-1:0] quiesce_req;
    logic [N-1:0] idle;
    logic [N-1:0][1:0] inflight_cnt;
    logic [N-1:0] mis;
    idscp_rcv_pkg::rtm_w_t rtm_w;
    idscp_rcv_pkg::rtm_m_t rtm_m;

    for (genvar h = 0; h < N; h++) begin : g_hart_events
      logic here;
      assign here = (w_q.hidx == hart_idx_t'(h));
      // Quiescing, or stopped by its run bit: each record of the hart then ends its interval,
      // so that the stores of a stopped hart are released (recovery chapter, Commit points).
      assign quiesce[h] = rc_ctrl_i[h].quiesce_req || !rc_ctrl_i[h].run;
      assign halted[h] = dbg_rsp_o[h].halted;
      assign rec[h] = retire_d.valid && here;
      assign park[h] = w_park && here;
      assign perr[h] = w_error && here && rcv_active[h];
      assign cmd[h] = rc_ctrl_i[h].rollback;
      assign log_we[h] = rf_we[h] && !rcv_rf_we[h] && !walk_we[h];
      assign walk_row[h] = walk_addr[h];
      assign quiesce_req[h] = rc_ctrl_i[h].quiesce_req;
      // Stopped: RUN clear, no restart, nothing in flight, no park and no divide.
      assign idle[h] = !rc_ctrl_i[h].run && !rc_ctrl_i[h].quiesce_req && !inflight[h] &&
                       !parked[h] && !div_busy_h[h];
      assign inflight_cnt[h] = 2'(x_q.valid && (x_q.hidx == hart_idx_t'(h))) +
                               2'(m_q.valid && (m_q.hidx == hart_idx_t'(h))) +
                               2'(w_q.valid && (w_q.hidx == hart_idx_t'(h)));
      assign mis[h] = w_mis_take && here;
    end

    // The W record and the M-stage instruction, for the redundant-thread pairs.
    always_comb begin
      rtm_w = '0;
      rtm_w.rec = retire_d.valid;
      rtm_w.hidx = 3'(w_q.hidx);
      rtm_w.pc = w_q.pc;
      rtm_w.trap = w_trap;
      rtm_w.trap_irq = w_trap_irq;
      rtm_w.cause = w_trap_cause;
      rtm_w.cpl = w_q.cpl;
      rtm_w.exc = w_q.exc;
      rtm_w.is_mem = w_q.is_mem;
      rtm_w.op = w_q.lsu_op;
      rtm_w.amo = w_q.amo;
      rtm_w.be = w_q.mem_be;
      rtm_w.addr = w_q.mem_addr;
      rtm_w.wdata = w_q.mem_wdata;
      rtm_w.is_csr = w_q.is_csr;
      rtm_w.csr_addr = w_q.csr_addr;
      rtm_w.csr_we = w_csr_we;
      rtm_w.csr_wdata = w_q.csr_wdata;
      rtm_w.mret = w_mret;
      rtm_w.rf_we = w_rf_we;
      rtm_w.rd = w_q.rd;
      rtm_w.rd_value = w_rf_wdata;
      rtm_w.ins_rd_we = w_q.rd_we;
      rtm_w.is_load = w_q.is_load;
      rtm_w.result = w_q.result;
      rtm_m = '0;
      rtm_m.valid = m_q.valid && !hart_kill[m_h];
      rtm_m.hidx = 3'(m_q.hidx);
      rtm_m.cpl = m_q.cpl;
      rtm_m.exc = m_q.exc;
      rtm_m.is_mem = m_q.is_mem;
      rtm_m.op = m_q.lsu_op;
      rtm_m.amo = m_q.amo;
      rtm_m.be = m_q.mem_be;
      rtm_m.addr = m_q.mem_addr;
      rtm_m.wdata = m_q.mem_wdata;
      rtm_m.is_csr = m_q.is_csr;
      rtm_m.csr_addr = m_q.csr_addr;
      rtm_m.csr_we = m_q.csr_we;
      rtm_m.csr_wdata = m_q.csr_wdata;
      rtm_m.pc = m_q.pc;
      rtm_m.is_div = m_q.is_div;
      rtm_m.is_mret = m_q.is_mret;
      rtm_m.rd_we = m_q.rd_we;
      rtm_m.rd = m_q.rd;
      rtm_m.result = m_q.result;
    end

    // Records that end their interval: a trap, MRET, WFI, a CSR write, a completion and an
    // access of the hart fast page (performed at W or parked).
    assign fast_page = w_q.is_mem &&
                       (w_q.mem_addr[AddrW-1:FastPageBits] == FastPageBase[AddrW-1:FastPageBits]);
    assign rec_end = w_trap || w_mret || w_sleep || w_csr_we || w_q.cpl || fast_page ||
                     (t_w && w_flag.perf);

    idscp_rcv_top #(
        .Cfg(Cfg)
    ) u_rcv (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .win_re_i     (rcv_win_re),
        .win_we_i     (rcv_win_we),
        .win_addr_i   (rcv_win_addr),
        .win_wdata_i  (rcv_win_wdata),
        .win_strb_i   (rcv_win_strb),
        .win_rdata_o  (rcv_win_rdata),
        .win_error_o  (rcv_win_error),
        .restart_i    (restart),
        .quiesce_i    (quiesce),
        .quiesce_req_i(quiesce_req),
        .idle_i       (idle),
        .halted_i     (halted),
        .parked_i     (parked),
        .walk_we_i    (walk_we),
        .walk_addr_i  (walk_row),
        .redir_gnt_i  (redir_gnt),
        .redir_pc_i   (redir_pc),
        .rec_i        (rec),
        .rec_next_pc_i(w_next_pc),
        .rec_cpl_i    (w_q.cpl),
        .rec_end_i    (rec_end),
        .park_i       (park),
        .perr_i       (perr),
        .perr_reg_i   (w_q.par_reg),
        .wdt_timeout_i(wdt_timeout_i),
        .cmd_i        (cmd),
        .mismatch_i   ('0),
        .log_we_i     (log_we),
        .log_rd_i     (rf_waddr),
        .log_data_i   (rf_wdata),
        .st_valid_i   (rcv_st_valid_i),
        .st_i         (rcv_st_i),
        .rel_valid_o  (rcv_rel_valid_o),
        .rel_st_o     (rcv_rel_o),
        .rel_ready_i  (rcv_rel_ready_i),
        .ld_i         (rcv_ld_i),
        .ld_overlap_o (rcv_ld_overlap_o),
        .inflight_i   (inflight_cnt),
        .rtm_w_i      (rtm_w),
        .rtm_m_i      (rtm_m),
        .rtm_mis_i    (mis),
        .rtm_trail_o  (rtm_trail),
        .rtm_wflag_o  (rtm_wflag),
        .csr_load_o   (rtm_csr_load),
        .pop_hold_o   (rtm_pop_hold_o),
        .perr_ok_o    (rcv_perr_ok),
        .active_o     (rcv_active),
        .busy_o       (rcv_busy_o),
        .stall_o      (rcv_stall),
        .kill_o       (rcv_kill),
        .restoring_o  (rcv_restoring),
        .stop_o       (rcv_stop),
        .hold_halt_o  (rcv_hold_halt),
        .rf_we_o      (rcv_rf_we),
        .rf_waddr_o   (rcv_rf_waddr),
        .rf_wdata_o   (rcv_rf_wdata),
        .redir_req_o  (rcv_redir_req),
        .redir_pc_o   (rcv_redir_pc),
        .csr_i        (csr_ckpt),
        .csr_chg_i    (csr_chg),
        .csr_we_o     (rcv_csr_we),
        .csr_o        (rcv_csr),
        .rec_valid_o  (rcv_rec_valid),
        .rec_o        (rcv_rec),
        .rec_take_i   (rcv_rec_take),
        .ev_o         (rcv_ev),
        .ev_take_i    (rcv_ev_take),
        .inj_i        (rcv_inj_i),
        .inj_done_o   (rcv_inj_done_o),
        .bist_req_i   (bist_req_i),
        .bist_rsp_o   (bist_rsp_o)
    );

    assign rcv_kill_o = rcv_kill;
    assign rcv_hold_o = rcv_active;
  end else begin : g_no_rcv
    // Without the recovery unit no hart is checkpointed (the value serves only the unit's
    // event terms, which do not exist here).
    logic unused_rcv_active;
    assign rcv_active = '0;
    assign unused_rcv_active = ^rcv_active;
    assign rcv_perr_ok = '0;
    assign rtm_trail = '0;
    assign rtm_wflag = '0;
    assign rtm_csr_load = '0;
    assign rtm_pop_hold_o = '0;
    assign rcv_kill = '0;
    assign rcv_stall = '0;
    assign rcv_restoring = '0;
    assign rcv_stop = '0;
    assign rcv_hold_halt = '0;
    assign rcv_rf_we = '0;
    assign rcv_rf_waddr = '0;
    assign rcv_rf_wdata = '0;
    assign rcv_redir_req = '0;
    assign rcv_redir_pc = '0;
    assign rcv_csr_we = '0;
    assign rcv_csr = '0;
    assign rcv_rec_valid = 1'b0;
    assign rcv_rec = '0;
    assign rcv_ev = '0;
    assign rcv_win_rdata = '0;
    assign rcv_win_error = 1'b1;
    assign rcv_kill_o = '0;
    assign rcv_hold_o = '0;
    assign rcv_busy_o = '0;
    assign rcv_rel_valid_o = 1'b0;
    assign rcv_rel_o = '0;
    assign rcv_ld_overlap_o = 1'b0;
    assign bist_rsp_o = '0;
    assign rcv_inj_done_o = '0;
    logic unused_rcv_inj;
    assign unused_rcv_inj = ^rcv_inj_i;
    logic unused_rcv;
    assign unused_rcv = ^{wdt_timeout_i, rcv_st_valid_i, rcv_st_i, rcv_rel_ready_i, rcv_ld_i,
                          bist_req_i,
                          rcv_win_re, rcv_win_we, rcv_win_addr, rcv_win_wdata, rcv_win_strb,
                          rcv_ev_take, rcv_rec_take, w_mis_take, csr_ckpt, csr_chg};
  end

endmodule
