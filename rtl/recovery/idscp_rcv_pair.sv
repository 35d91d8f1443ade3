// idscp_rcv_pair: one hart pair in redundant-thread mode (Cfg.rtm): leading hart 2p + 1,
// trailing hart 2p + 2. Function: the load value queue and the store compare queue, filled from
// the leading hart's W-stage records through push registers (with the leading hart's
// register-write signature, and a mark entry at a record with a CSR effect and after K records
// without an entry); the record numbers of both harts and the lag; the issue conditions of both
// harts; the checks of the trailing hart's M-stage instruction against the oldest and next
// entries, registered as the flags of its W cycle (interrupt, fault, substituted rd value,
// mismatch, consumption, the pair's commit point after or before the record); the caught-up
// commit point and its signature compare; the mismatch event, the pair's trigger hold, the
// leading hart's rollback record, redirect and CSR load; status.
// Latency: a W record of the leading hart is in its queue two cycles later; a check in M acts in
// the next cycle (W); a mismatch in W cycle w is a trigger in w (the caller's W stage) and an
// event offered from w + 1; a commit point of the trailing hart closes the leading hart's
// compared held stores in the next cycle (lead_bnd_o); the trigger hold and the leading hart's
// busy term are flops and a few gates. Handshakes: ev_valid_o/ev_take_i and
// l_rec_req_o/l_rec_take_i hold their payload until taken; queue pushes and pops as
// idscp_rcv_rtmq.
`include "idscp_assert.svh"

module idscp_rcv_pair #(
    parameter int unsigned LvqEntries = 16,
    parameter int unsigned ScqEntries = 8,
    parameter int unsigned LeadIdx = 0,  // hart index (hart id - 1) of the leading hart
    parameter int unsigned LogEntries = 32,  // the recovery log's entries (the interval bound)
    localparam int unsigned TrailIdx = LeadIdx + 1,
    localparam int unsigned LvqCntW = $clog2(LvqEntries + 1),
    localparam int unsigned ScqCntW = $clog2(ScqEntries + 1)
) (
    // Clock and reset
    input  logic                                clk_i,
    input  logic                                rst_ni,
    // Mode: the pair's RTM_CTRL bit, and a write that changes it (pulse)
    input  logic                                on_i,
    input  logic                                ctrl_chg_i,
    // RCV_INTERVAL (K: records of the leading hart between two load value queue entries)
    input  logic                          [6:0] interval_i,
    // Hart state ([0] leading, [1] trailing)
    input  logic                          [1:0] restart_i,
    input  logic                                l_quiesce_req_i,
    input  logic                                l_parked_i,
    input  logic                                l_busy_i,         // the leading hart's busy flag
    input  idscp_rcv_pkg::rcv_pair_info_t       l_info_i,
    input  idscp_rcv_pkg::rcv_pair_info_t       t_info_i,
    input  idscp_pkg::addr_t                    t_ckpt_pc_i,
    input  logic                                t_kill_i,
    input  logic                                t_restoring_i,
    input  logic                          [1:0] t_inflight_i,     // trailing hart in X, M, W
    // Pipeline: the W record, the trailing hart's W events, the M-stage instruction
    input  idscp_rcv_pkg::rtm_w_t               w_i,
    input  logic                                t_mis_take_i,     // the mismatch acts in W
    input  logic                                t_perr_i,         // parity error in its W
    input  idscp_rcv_pkg::rtm_m_t               m_i,
    output idscp_rcv_pkg::rtm_wflag_t           wflag_o,
    // Issue conditions and the leading hart's busy term
    output logic                                l_stall_o,
    output logic                                t_stall_o,
    output logic                                l_pair_busy_o,
    // Leading hart's held stores: one compared; the trailing hart's commit point of the previous
    // cycle (closes the compared ones). Trailing hart's unit: the pair's triggers wait.
    output logic                                lead_cmp_o,
    output logic                                lead_bnd_o,
    output logic                                hold_trig_o,
    // Trailing hart's unit: the pair's commit point after the W record (or at the current point
    // when caught up), before the W record (interval mark), after an access performed after
    // commit; a mismatch at the caught-up point
    output logic                                pair_bnd_o,
    output logic                                pair_pre_o,
    output logic                                pair_perf_o,
    output logic                                cu_mis_o,
    // Leading hart's rollback: record, redirect, restoring, CSR load
    output logic                                l_rec_req_o,
    output idscp_pkg::retire_t                  l_rec_o,
    input  logic                                l_rec_take_i,
    input  logic                                t_redir_req_i,
    input  idscp_pkg::addr_t                    t_redir_pc_i,
    output logic                                l_redir_req_o,
    output idscp_pkg::addr_t                    l_redir_pc_o,
    input  logic                                l_redir_gnt_i,
    output logic                                l_restoring_o,
    output logic                                l_csr_load_o,
    // Mismatch event (ERR_SRC_RTM) and status
    output logic                                ev_valid_o,
    output idscp_pkg::err_event_t               ev_o,
    input  logic                                ev_take_i,
    output idscp_rcv_pkg::rtm_status_t          status_o
);

  import idscp_pkg::*;
  import idscp_cmp_pkg::*;
  import idscp_rcv_pkg::*;

  `IDSCP_STATIC_ASSERT(g_lvq_check, LvqEntries >= 2 * RtmReserve,
                       "idscp_rcv_pair: the load value queue needs at least 8 entries")
  `IDSCP_STATIC_ASSERT(g_scq_check, ScqEntries >= 2 * RtmReserve,
                       "idscp_rcv_pair: the store compare queue needs at least 8 entries")
  `IDSCP_STATIC_ASSERT(g_lead_check, (LeadIdx % 2) == 0,
                       "idscp_rcv_pair: the leading hart has an even index (odd hart id)")

  localparam int unsigned LvqW = $bits(lvq_ent_t);
  localparam int unsigned ScqW = $bits(scq_ent_t);
  localparam logic [7:0] LagStall = 8'(RtmLagMax - RtmReserve);
  localparam hart_id_t TrailId = hart_id_t'(TrailIdx + 1);
  localparam hart_id_t LeadId = hart_id_t'(LeadIdx + 1);
  // The longest interval of the trailing hart's log (idscp_rcv_hart: L - RcvReserve - 1).
  localparam int unsigned MaxInterval = LogEntries - RcvReserve - 1;

  `IDSCP_STATIC_ASSERT(g_intw_check, RcvIntervalW == 7,
                       "idscp_rcv_pair: interval_i is the 7-bit RCV_INTERVAL field")
  `IDSCP_STATIC_ASSERT(g_interval_check, (MaxInterval >= 1) && (MaxInterval < 128),
                       "idscp_rcv_pair: the log must hold an interval of 1 to 127 records")

  // ------------------------------------------------------------------ pair reset
  logic clear;
  assign clear = restart_i[0] || restart_i[1] || t_info_i.discard || ctrl_chg_i ||
                 l_quiesce_req_i || !on_i;

  // ------------------------------------------------------------------ records of both harts
  logic l_rec;
  logic t_rec;
  assign l_rec = on_i && w_i.rec && (w_i.hidx == 3'(LeadIdx));
  assign t_rec = on_i && w_i.rec && (w_i.hidx == 3'(TrailIdx));

  rtm_cnt_t l_cnt_q;
  rtm_cnt_t t_cnt_q;
  logic [7:0] lag_q;

  // ------------------------------------------------------------------ signatures
  logic l_we;
  logic t_we;
  logic t_pw_we;
  word_t t_pw_data;
  logic [1:0] m_sig_we;
  word_t [1:0] m_sig_data;
  logic [1:0] ent_pre;
  word_t l_sig_after;
  word_t l_sig_before;
  word_t [2:0] sig_cand;
  logic regs_eq;
  rtm_wflag_t wflag_q;

  assign l_we = l_rec && w_i.rf_we;
  assign t_we = t_rec && w_i.rf_we;
  // The trailing hart's W write as its W flops give it: rd unless the record traps; the value
  // from the pair's flags (a load or a CSR read from the queue) or its result.
  assign t_pw_we = w_i.ins_rd_we && !w_i.exc && !wflag_q.irq && !wflag_q.fault;
  assign t_pw_data = (w_i.is_load || wflag_q.csr) ? wflag_q.value : w_i.result;

  idscp_rcv_sig u_sig (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear),
      .l_we_i     (l_we),
      .t_we_i     (t_we),
      .w_rd_i     (w_i.rd),
      .w_data_i   (w_i.rd_value),
      .t_pw_we_i  (t_pw_we),
      .t_pw_data_i(t_pw_data),
      .m_rd_i     (m_i.rd),
      .m_we_i     (m_sig_we),
      .m_data_i   (m_sig_data),
      .ent_pre_i  (ent_pre),
      .l_sig_o    (l_sig_after),
      .l_sig_pre_o(l_sig_before),
      .cand_o     (sig_cand),
      .regs_eq_o  (regs_eq)
  );

  // ------------------------------------------------------------------ push classification
  // The leading hart's record: an interrupt, a fault of the load-store unit, an access other
  // than a held store, a non-deterministic CSR read, a mark (LVQ); a held store (SCQ). A mark:
  // a record with a CSR effect (a trap by its own exception, MRET, CSR write), or the first
  // record that may be one once K records of the trailing hart's interval have passed.
  logic lvq_push_d;
  lvq_ent_t lvq_ent_d;
  logic scq_push_d;
  scq_ent_t scq_ent_d;
  logic l_fault;
  logic l_held_st;
  logic l_own_exc;
  rtm_mark_e l_mark;
  logic [7:0] mark_cnt_q;  // records of the trailing hart's interval as the leading hart counts
  logic [6:0] mark_k;

  assign l_fault = w_i.trap && !w_i.trap_irq && w_i.is_mem && (w_i.cpl || !w_i.exc);
  assign l_held_st = !w_i.trap && w_i.is_mem && (w_i.op == LSU_STORE) && !w_i.cpl;
  assign l_own_exc = w_i.trap && !w_i.trap_irq && !l_fault;
  assign mark_k = ((interval_i == '0) || (interval_i > 7'(MaxInterval))) ?
      7'(MaxInterval) : interval_i;

  always_comb begin
    l_mark = MARK_POINT;
    if (l_own_exc) begin
      l_mark = MARK_TRAP;
    end else if (w_i.mret) begin
      l_mark = MARK_MRET;
    end else if (w_i.csr_we) begin
      l_mark = MARK_CSR;
    end
  end

  always_comb begin
    lvq_ent_d = '0;
    lvq_ent_d.cnt = l_cnt_q;
    lvq_ent_d.cpl = w_i.cpl;
    lvq_ent_d.op = w_i.op;
    lvq_ent_d.amo = w_i.amo;
    lvq_ent_d.be = w_i.be;
    lvq_ent_d.addr = w_i.addr;
    lvq_ent_d.wdata = w_i.wdata;
    lvq_ent_d.value = w_i.rd_value;
    lvq_ent_d.sig = l_sig_after;
    lvq_push_d = 1'b0;
    if (w_i.trap && w_i.trap_irq) begin
      lvq_push_d = 1'b1;
      lvq_ent_d.kind = LVQ_IRQ;
      lvq_ent_d.cpl = 1'b0;
      lvq_ent_d.value = word_t'(w_i.cause);
    end else if (l_fault) begin
      lvq_push_d = 1'b1;
      lvq_ent_d.kind = LVQ_FAULT;
      lvq_ent_d.cpl = 1'b0;
      lvq_ent_d.value = word_t'(w_i.cause);
    end else if (!w_i.trap && w_i.is_mem && !l_held_st) begin
      lvq_push_d = 1'b1;
      lvq_ent_d.kind = LVQ_ACCESS;
    end else if (!w_i.trap && w_i.is_csr && rtm_csr_nondet(w_i.csr_addr)) begin
      lvq_push_d = 1'b1;
      lvq_ent_d.kind = LVQ_CSR;
      lvq_ent_d.cpl = 1'b0;
      lvq_ent_d.addr = addr_t'(w_i.csr_addr);
      lvq_ent_d.csr_we = w_i.csr_we;
      lvq_ent_d.wdata = w_i.csr_wdata;
    end else if (!l_held_st && ((l_mark != MARK_POINT) || (mark_cnt_q >= 8'(mark_k)))) begin
      lvq_push_d = 1'b1;
      lvq_ent_d.kind = LVQ_MARK;
      lvq_ent_d.mark = l_mark;
      lvq_ent_d.cpl = 1'b0;
      lvq_ent_d.addr = addr_t'(w_i.csr_addr);
      lvq_ent_d.csr_we = w_i.csr_we;
      lvq_ent_d.wdata = w_i.csr_wdata;
      lvq_ent_d.value = w_i.pc;
      // An interval mark's commit point lies before the record: the signature before it.
      if (l_mark == MARK_POINT) begin
        lvq_ent_d.sig = l_sig_before;
      end
    end
    lvq_push_d = lvq_push_d && l_rec;
  end

  // The interval as the trailing hart will have it: 0 after a record with an entry that ends
  // it, 1 after an interval mark (the record opens the next interval), else one more per record
  // (saturating).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_cnt_q <= '0;
    end else if (clear) begin
      mark_cnt_q <= '0;
    end else if (l_rec) begin
      if (lvq_push_d) begin
        mark_cnt_q <= ((lvq_ent_d.kind == LVQ_MARK) && (lvq_ent_d.mark == MARK_POINT)) ? 8'd1 :
            8'd0;
      end else if (mark_cnt_q != 8'hFF) begin
        mark_cnt_q <= mark_cnt_q + 8'd1;
      end
    end
  end

  always_comb begin
    scq_ent_d = '0;
    scq_ent_d.cnt = l_cnt_q;
    scq_ent_d.be = w_i.be;
    scq_ent_d.addr = w_i.addr;
    scq_ent_d.wdata = w_i.wdata;
    scq_push_d = l_rec && l_held_st;
  end

  // Push registers: control reset, payload with enable.
  logic lvq_push_q;
  lvq_ent_t lvq_push_ent_q;
  logic scq_push_q;
  scq_ent_t scq_push_ent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lvq_push_q <= 1'b0;
      scq_push_q <= 1'b0;
    end else begin
      lvq_push_q <= lvq_push_d && !clear;
      scq_push_q <= scq_push_d && !clear;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lvq_push_d) begin
      lvq_push_ent_q <= lvq_ent_d;
    end
    if (scq_push_d) begin
      scq_push_ent_q <= scq_ent_d;
    end
  end

  // ------------------------------------------------------------------ queues
  logic lvq_pop;
  logic scq_pop;
  logic lvq_hv;
  logic lvq_nv;
  logic scq_hv;
  logic scq_nv;
  logic [LvqW-1:0] lvq_head_raw;
  logic [LvqW-1:0] lvq_next_raw;
  logic [ScqW-1:0] scq_head_raw;
  logic [ScqW-1:0] scq_next_raw;
  lvq_ent_t lvq_head;
  lvq_ent_t lvq_next;
  scq_ent_t scq_head;
  scq_ent_t scq_next;
  logic [LvqCntW-1:0] lvq_used;
  logic [ScqCntW-1:0] scq_used;

  assign lvq_pop = t_rec && wflag_q.pop_lvq;
  assign scq_pop = t_rec && wflag_q.pop_scq;

  idscp_rcv_rtmq #(
      .Width  (LvqW),
      .Entries(LvqEntries)
  ) u_lvq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear),
      .push_i      (lvq_push_q),
      .push_data_i (lvq_push_ent_q),
      .pop_i       (lvq_pop),
      .head_valid_o(lvq_hv),
      .head_o      (lvq_head_raw),
      .next_valid_o(lvq_nv),
      .next_o      (lvq_next_raw),
      .used_o      (lvq_used)
  );

  idscp_rcv_rtmq #(
      .Width  (ScqW),
      .Entries(ScqEntries)
  ) u_scq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear),
      .push_i      (scq_push_q),
      .push_data_i (scq_push_ent_q),
      .pop_i       (scq_pop),
      .head_valid_o(scq_hv),
      .head_o      (scq_head_raw),
      .next_valid_o(scq_nv),
      .next_o      (scq_next_raw),
      .used_o      (scq_used)
  );

  assign lvq_head   = lvq_ent_t'(lvq_head_raw);
  assign lvq_next   = lvq_ent_t'(lvq_next_raw);
  assign scq_head   = scq_ent_t'(scq_head_raw);
  assign scq_next   = scq_ent_t'(scq_next_raw);

  // The trailing hart compares one of the leading hart's held stores.
  assign lead_cmp_o = scq_pop && !clear;

  // The trailing hart's commit point reaches the leading hart's held-store queue one cycle later
  // (the point follows the late W record; the queue's close logic then starts from this flop).
  // A commit point always commits: no pair reset drops it (the queue keeps the entries that it
  // closes in a discard of the same cycle).
  logic lead_bnd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lead_bnd_q <= 1'b0;
    end else begin
      lead_bnd_q <= on_i && t_info_i.bnd;
    end
  end

  assign lead_bnd_o = lead_bnd_q;

  // ------------------------------------------------------------------ checks in M
  logic m_here;
  rtm_wflag_t wflag_d;

  assign m_here = on_i && m_i.valid && (m_i.hidx == 3'(TrailIdx));

  idscp_rcv_chk u_chk (
      .m_i         (m_i),
      .cnt_i       (t_cnt_q),
      .w_rec_i     (t_rec),
      .w_pop_lvq_i (wflag_q.pop_lvq),
      .w_pop_scq_i (wflag_q.pop_scq),
      .lvq_hv_i    (lvq_hv),
      .lvq_head_i  (lvq_head),
      .lvq_nv_i    (lvq_nv),
      .lvq_next_i  (lvq_next),
      .scq_hv_i    (scq_hv),
      .scq_head_i  (scq_head),
      .scq_nv_i    (scq_nv),
      .scq_next_i  (scq_next),
      .sig_cand_i  (sig_cand),
      .m_sig_we_o  (m_sig_we),
      .m_sig_data_o(m_sig_data),
      .ent_pre_o   (ent_pre),
      .wflag_o     (wflag_d)
  );

  // W flags: reset control bits; the value is datapath.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wflag_q <= '0;
    end else if (m_here && !clear) begin
      wflag_q <= wflag_d;
    end else begin
      wflag_q <= '0;
    end
  end

  assign wflag_o = wflag_q;

  // ------------------------------------------------------------------ numbers and lag
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l_cnt_q <= '0;
      t_cnt_q <= '0;
      lag_q   <= '0;
    end else if (clear) begin
      l_cnt_q <= '0;
      t_cnt_q <= '0;
      lag_q   <= '0;
    end else begin
      l_cnt_q <= l_cnt_q + rtm_cnt_t'(l_rec);
      t_cnt_q <= t_cnt_q + rtm_cnt_t'(t_rec);
      // A trailing record after a pair reset of the leading hart alone finds the lag at 0: the
      // lag does not wrap (the pair is then not in step until both harts restart).
      lag_q   <= lag_q + 8'(l_rec) - 8'(t_rec && (lag_q != '0));
    end
  end

  // ------------------------------------------------------------------ start and issue
  // Both harts must have started since reset, a restart of either, or the write setting the bit.
  logic [1:0] need_start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      need_start_q <= 2'b11;
    end else begin
      for (int unsigned i = 0; i < 2; i++) begin
        if (restart_i[i] || (ctrl_chg_i && !on_i)) begin
          need_start_q[i] <= 1'b1;
        end else if ((i == 0) ? l_info_i.start : t_info_i.start) begin
          need_start_q[i] <= 1'b0;
        end
      end
    end
  end

  // An LVQ or SCQ entry in a push register counts as used.
  logic [LvqCntW:0] lvq_taken;
  logic [ScqCntW:0] scq_taken;
  logic l_redir_pend_q;
  logic l_redir_ready_q;

  assign lvq_taken = (LvqCntW + 1)'(lvq_used) + (LvqCntW + 1)'(lvq_push_q);
  assign scq_taken = (ScqCntW + 1)'(scq_used) + (ScqCntW + 1)'(scq_push_q);
  assign l_stall_o = on_i && ((lvq_taken > (LvqCntW + 1)'(LvqEntries - RtmReserve)) ||
                              (scq_taken > (ScqCntW + 1)'(ScqEntries - RtmReserve)) ||
                              (lag_q >= LagStall) || (need_start_q != 2'b00) || t_info_i.trig ||
                              t_restoring_i || l_redir_pend_q);
  // The trailing hart issues only an instruction whose record the leading hart has retired.
  assign t_stall_o = on_i && (lag_q <= 8'(t_inflight_i));

  // ------------------------------------------------------------------ the pair's commit points
  // After a W record of the trailing hart that consumed an entry and agreed (the flags), before
  // it for an interval mark; when caught up (nothing of the trailing hart in flight, the lag 0)
  // at its current point if the two signature registers are equal, else a mismatch of kind 6.
  logic cu_here;
  logic cu_mis;

  assign cu_here = on_i && !clear && (lag_q == '0) && t_info_i.open && t_info_i.can_take &&
                   !t_info_i.trig;
  assign cu_mis = cu_here && !regs_eq;
  assign pair_bnd_o = (t_rec && wflag_q.bnd) || (cu_here && regs_eq);
  assign pair_pre_o = t_rec && wflag_q.pre;
  // After an access that the leading hart performed after commit: declared also while a
  // trigger waits for it (section Rollback of a pair).
  assign pair_perf_o = t_rec && wflag_q.bnd && wflag_q.perf;
  assign cu_mis_o = cu_mis;
  // The leading hart's accesses after commit wait until the trailing hart has caught up and
  // declared the commit point there; not while the leading hart quiesces for its restart. The
  // quiesce request of the run controller is taken from a register: the term falls one cycle
  // after the request rises (a longer wait), and stays low in the cycle after the request falls,
  // the cycle after the restart pulse, in which the restarted hart has nothing in flight.
  logic l_qreq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l_qreq_q <= 1'b0;
    end else begin
      l_qreq_q <= l_quiesce_req_i;
    end
  end

  assign l_pair_busy_o = on_i && !l_qreq_q && ((lag_q != '0) || t_info_i.open);

  // ------------------------------------------------------------------ trigger hold
  // While the leading hart may have performed an access after commit that the trailing hart has
  // not retired, a trigger waits (not when the trailing hart's own W instruction is blocked).
  // The hold is a register whose input is the hold of the next cycle, from the next state of its
  // terms: the trailing hart's kill is an AND of flops. An access that the load-store unit may
  // issue in this cycle (the leading hart parked with its busy flag low) holds from the next
  // cycle on (l_perf_q); a kill in this cycle cancels it before its issue.
  logic [LvqCntW-1:0] perf_cnt_q;
  logic [LvqCntW-1:0] perf_cnt_d;
  logic l_perf_q;
  logic l_perf_d;
  logic t_blocked_q;
  logic t_blocked_d;
  logic hold_q;
  logic hold_d;
  logic lvq_pop_perf;

  logic lvq_push_perf;
  logic hold_now;

  assign lvq_pop_perf  = lvq_pop && wflag_q.perf;
  assign lvq_push_perf = lvq_push_q && lvq_push_ent_q.cpl;

  always_comb begin
    if (clear) begin
      perf_cnt_d = '0;
    end else begin
      perf_cnt_d = perf_cnt_q + LvqCntW'(lvq_push_perf) - LvqCntW'(lvq_pop_perf);
    end
    // The pair's kill cancels the leading hart's parked request (kill_o follows the trailing
    // hart's).
    l_perf_d = l_perf_q;
    if (clear || l_rec || t_kill_i) begin
      l_perf_d = 1'b0;
    end else if (on_i && l_parked_i && !l_busy_i) begin
      l_perf_d = 1'b1;
    end
    t_blocked_d = t_blocked_q;
    if (restart_i[1] || t_kill_i) begin
      t_blocked_d = 1'b0;
    end else if (on_i && (t_mis_take_i || t_perr_i)) begin
      t_blocked_d = 1'b1;
    end
  end

  // The next cycle's push register: a performed access entry of this cycle's leading record.
  assign hold_d = (on_i ^ ctrl_chg_i) && !t_blocked_d &&
                  ((perf_cnt_d != '0) || (lvq_push_d && !clear && lvq_ent_d.cpl) || l_perf_d);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perf_cnt_q <= '0;
      l_perf_q <= 1'b0;
      t_blocked_q <= 1'b0;
      hold_q <= 1'b0;
    end else begin
      perf_cnt_q <= perf_cnt_d;
      l_perf_q <= l_perf_d;
      t_blocked_q <= t_blocked_d;
      hold_q <= hold_d;
    end
  end

  assign hold_trig_o = hold_q;

  // ------------------------------------------------------------------ leading hart's rollback
  // D_L: the trailing hart's records since the common checkpoint plus the lag, at the kill.
  logic [8:0] l_undo_q;
  logic l_rec_req_q;
  retire_t l_rec_q;
  addr_t l_redir_pc_q;

  always_ff @(posedge clk_i) begin
    if (t_kill_i) begin
      l_undo_q <= 9'(t_info_i.open_rec) + 9'(lag_q);
    end
    if (t_info_i.rb_start) begin
      l_rec_q <= '0;
      l_rec_q.valid <= 1'b1;
      l_rec_q.hart <= LeadId;
      l_rec_q.pc <= t_ckpt_pc_i;
      l_rec_q.trap <= 1'b1;
      l_rec_q.rollback <= 1'b1;
      l_rec_q.cause <= XLen'(t_info_i.trig_code);
      l_rec_q.tval <= XLen'(l_undo_q);
    end
    if (t_redir_req_i && l_redir_pend_q && !l_redir_ready_q) begin
      l_redir_pc_q <= t_redir_pc_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l_rec_req_q <= 1'b0;
      l_redir_pend_q <= 1'b0;
      l_redir_ready_q <= 1'b0;
    end else if (restart_i[0] || restart_i[1]) begin
      l_rec_req_q <= 1'b0;
      l_redir_pend_q <= 1'b0;
      l_redir_ready_q <= 1'b0;
    end else begin
      if (on_i && t_info_i.rb_start) begin
        l_rec_req_q <= 1'b1;
      end else if (l_rec_take_i) begin
        l_rec_req_q <= 1'b0;
      end
      if (on_i && t_info_i.rb_start) begin
        l_redir_pend_q <= 1'b1;
      end else if (l_redir_gnt_i) begin
        l_redir_pend_q <= 1'b0;
      end
      if (l_redir_gnt_i) begin
        l_redir_ready_q <= 1'b0;
      end else if (t_redir_req_i && l_redir_pend_q) begin
        l_redir_ready_q <= 1'b1;
      end
    end
  end

  assign l_rec_req_o = l_rec_req_q;
  assign l_rec_o = l_rec_q;
  assign l_redir_req_o = l_redir_pend_q && l_redir_ready_q;
  assign l_redir_pc_o = l_redir_pc_q;
  assign l_restoring_o = t_restoring_i || l_redir_pend_q;
  assign l_csr_load_o = on_i && t_info_i.discard;

  // ------------------------------------------------------------------ mismatch event, status
  logic ev_valid_q;
  err_event_t ev_q;
  logic [7:0] mis_cnt_q;
  rtm_mis_e last_kind_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_valid_q  <= 1'b0;
      mis_cnt_q   <= '0;
      last_kind_q <= MIS_NONE;
    end else begin
      if (on_i && (t_mis_take_i || cu_mis) && !ev_valid_q) begin
        ev_valid_q <= 1'b1;
      end else if (ev_take_i) begin
        ev_valid_q <= 1'b0;
      end
      if (ctrl_chg_i && !on_i) begin
        mis_cnt_q   <= '0;
        last_kind_q <= MIS_NONE;
      end else if (on_i && (t_mis_take_i || cu_mis)) begin
        mis_cnt_q   <= (mis_cnt_q == 8'hFF) ? mis_cnt_q : (mis_cnt_q + 8'd1);
        last_kind_q <= t_mis_take_i ? wflag_q.kind : MIS_SIG;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if ((t_mis_take_i || cu_mis) && !ev_valid_q) begin
      ev_q <= '0;
      ev_q.valid <= 1'b1;
      ev_q.src <= ERR_SRC_RTM;
      ev_q.sev <= SEV_CORRECTED;
      ev_q.hart <= TrailId;
      ev_q.addr <= t_mis_take_i ? w_i.pc : t_info_i.cur_pc;
      ev_q.syndrome <= 16'(t_mis_take_i ? wflag_q.kind : MIS_SIG);
    end
  end

  assign ev_valid_o = ev_valid_q;
  assign ev_o = ev_q;

  always_comb begin
    status_o = '0;
    status_o.mismatches = mis_cnt_q;
    status_o.last_kind = last_kind_q;
    status_o.on = on_i;
    status_o.lvq_used = 7'(lvq_used);
    status_o.scq_used = 5'(scq_used);
    status_o.lag = lag_q;
  end

  logic unused;
  assign unused = ^{l_info_i, t_info_i.started};

  // In step: both harts started after the last pair reset and the trailing hart had nothing in
  // flight at the lag of 0 (assertions only: a restart of one hart alone leaves the pair out
  // of step until both restart).
  logic synced_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      synced_q <= 1'b0;
    end else if (clear) begin
      synced_q <= 1'b0;
    end else if ((need_start_q == 2'b00) && (lag_q == '0) && (t_inflight_i == '0)) begin
      synced_q <= 1'b1;
    end
  end

  // ------------------------------------------------------------------ assertions
  `IDSCP_ASSERT(a_lag_bound, lag_q <= 8'(RtmLagMax), clk_i, rst_ni)
  // The trailing hart never retires a record that the leading hart has not.
  `IDSCP_ASSERT(a_lag_positive, (synced_q && t_rec && !clear) |-> (lag_q != '0), clk_i, rst_ni)
  `IDSCP_ASSERT(a_in_flight_bound, (synced_q && !clear) |-> (8'(t_inflight_i) <= lag_q), clk_i,
                rst_ni)
  // A leading record makes at most one entry.
  `IDSCP_ASSERT(a_one_push, !(lvq_push_d && scq_push_d), clk_i, rst_ni)
  `IDSCP_ASSERT(a_pop_flags, !(wflag_q.pop_lvq && wflag_q.pop_scq), clk_i, rst_ni)
  // A mismatching instruction has no record.
  `IDSCP_ASSERT(a_mis_no_rec, !(wflag_q.mis && t_rec), clk_i, rst_ni)
  // The trailing hart's W write as its W flops give it (the signature compare's candidates) is
  // its register-file write.
  `IDSCP_ASSERT(a_pw_write,
                t_rec |-> ((t_pw_we == w_i.rf_we) && (!t_pw_we || (t_pw_data == w_i.rd_value))),
                clk_i, rst_ni)
  // A commit point of the pair is either after or before the record.
  `IDSCP_ASSERT(a_one_point, !(wflag_q.bnd && wflag_q.pre), clk_i, rst_ni)
  // The hold register equals the hold of its terms' flops.
  assign hold_now = on_i && !t_blocked_q && ((perf_cnt_q != '0) || lvq_push_perf || l_perf_q);
  `IDSCP_ASSERT(a_hold_reg, hold_q == hold_now, clk_i, rst_ni)

  `IDSCP_ASSERT_HANDSHAKE(a_ev_hs, ev_valid_o, ev_take_i, ev_o, clk_i, rst_ni)
  `IDSCP_ASSERT_HANDSHAKE(a_rec_hs, l_rec_req_o, l_rec_take_i, l_rec_o, clk_i, rst_ni)

endmodule
