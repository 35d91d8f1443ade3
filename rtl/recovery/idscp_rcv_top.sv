// idscp_rcv_top: recovery unit of the compute core (Cfg.recovery): one idscp_rcv_hart per
// compute hart, the recovery window's registers, the release of held stores into the store
// buffer (one a cycle, round-robin between the harts), the selection of the M-stage load lookup
// by hart, and the merge of the harts' rollback records and EMU events (round-robin; each waits
// in its hart's register until taken). With Cfg.rtm, one idscp_rcv_pair per hart pair: in
// redundant mode the trailing hart's unit takes the pair's triggers and holds its checkpoint, the
// leading hart's unit holds its stores, and the leading hart follows the trailing hart's kill,
// restore and stop; the pair's mismatch events join the event merge. Per hart an
// idscp_rcv_csr_ckpt holds the checkpoint CSR words and writes the CSR file on a restore (the
// leading hart of a pair in redundant mode takes the trailing hart's write).
// Latency: release and lookup as idscp_rcv_hart; a record or event is offered from the cycle
// after it is formed until rec_take_i / ev_take_i.
// Handshakes: rel_valid_o/rel_ready_i (each hart's store is held until taken; the arbiter may
// present another hart's store in the next cycle), rec_valid_o/rec_take_i, ev_o.valid/ev_take_i.
`include "idscp_assert.svh"

module idscp_rcv_top #(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain,
    localparam int unsigned N = Cfg.num_cmp_harts
) (
    // Clock and reset
    input  logic                                                               clk_i,
    input  logic                                                               rst_ni,
    // Recovery window access port (compute-core register block)
    input  logic                                                               win_re_i,
    input  logic                                                               win_we_i,
    input  logic                      [ 10:0]                                  win_addr_i,
    input  idscp_pkg::word_t                                                   win_wdata_i,
    input  logic                      [  3:0]                                  win_strb_i,
    output idscp_pkg::word_t                                                   win_rdata_o,
    output logic                                                               win_error_o,
    // Hart state (index h = hart id - 1)
    input  logic                      [N-1:0]                                  restart_i,
    input  logic                      [N-1:0]                                  quiesce_i,
    input  logic                      [N-1:0]                                  quiesce_req_i,
    input  logic                      [N-1:0]                                  idle_i,
    input  logic                      [N-1:0]                                  halted_i,
    input  logic                      [N-1:0]                                  parked_i,
    input  logic                      [N-1:0]                                  walk_we_i,
    input  logic                      [N-1:0][                            4:0] walk_addr_i,
    input  logic                      [N-1:0]                                  redir_gnt_i,
    input  idscp_pkg::addr_t          [N-1:0]                                  redir_pc_i,
    // W-stage events (for the hart in W)
    input  logic                      [N-1:0]                                  rec_i,
    input  idscp_pkg::addr_t                                                   rec_next_pc_i,
    input  logic                                                               rec_cpl_i,
    input  logic                                                               rec_end_i,
    input  logic                      [N-1:0]                                  park_i,
    input  logic                      [N-1:0]                                  perr_i,
    input  logic                      [  4:0]                                  perr_reg_i,
    // Other triggers
    input  logic                      [N-1:0]                                  wdt_timeout_i,
    input  logic                      [N-1:0]                                  cmd_i,
    input  logic                      [N-1:0]                                  mismatch_i,
    // Register-file writes of each hart (restore writes excluded)
    input  logic                      [N-1:0]                                  log_we_i,
    input  logic                      [N-1:0][                            4:0] log_rd_i,
    input  idscp_pkg::word_t          [N-1:0]                                  log_data_i,
    // Store buffer: held stores, release, load lookup
    input  logic                                                               st_valid_i,
    input  idscp_cmp_pkg::rcv_st_t                                             st_i,
    output logic                                                               rel_valid_o,
    output idscp_cmp_pkg::rcv_st_t                                             rel_st_o,
    input  logic                                                               rel_ready_i,
    input  idscp_cmp_pkg::rcv_ld_t                                             ld_i,
    output logic                                                               ld_overlap_o,
    // Redundant-thread mode (Cfg.rtm): pipeline taps and the trailing harts' W flags
    input  logic                      [N-1:0][                            1:0] inflight_i,
    input  idscp_rcv_pkg::rtm_w_t                                              rtm_w_i,
    input  idscp_rcv_pkg::rtm_m_t                                              rtm_m_i,
    input  logic                      [N-1:0]                                  rtm_mis_i,
    output logic                      [N-1:0]                                  rtm_trail_o,
    output idscp_rcv_pkg::rtm_wflag_t [N-1:0]                                  rtm_wflag_o,
    output logic                      [N-1:0]                                  csr_load_o,
    output logic                      [N-1:0]                                  pop_hold_o,
    output logic                      [N-1:0]                                  perr_ok_o,
    // Control of each hart
    output logic                      [N-1:0]                                  active_o,
    output logic                      [N-1:0]                                  busy_o,
    output logic                      [N-1:0]                                  stall_o,
    output logic                      [N-1:0]                                  kill_o,
    output logic                      [N-1:0]                                  restoring_o,
    output logic                      [N-1:0]                                  stop_o,
    output logic                      [N-1:0]                                  hold_halt_o,
    output logic                      [N-1:0]                                  rf_we_o,
    output logic                      [N-1:0][                            4:0] rf_waddr_o,
    output idscp_pkg::word_t          [N-1:0]                                  rf_wdata_o,
    output logic                      [N-1:0]                                  redir_req_o,
    output idscp_pkg::addr_t          [N-1:0]                                  redir_pc_o,
    // Checkpoint CSRs of each hart: its CSR flops, a write of them in the cycle before, and the
    // restore write into its CSR file
    input  idscp_rcv_pkg::rcv_csr_t   [N-1:0]                                  csr_i,
    input  logic                      [N-1:0][idscp_rcv_pkg::CkptCsrWords-1:0] csr_chg_i,
    output logic                      [N-1:0]                                  csr_we_o,
    output idscp_rcv_pkg::rcv_csr_t   [N-1:0]                                  csr_o,
    // Rollback record and EMU event (ERR_SRC_RCV)
    output logic                                                               rec_valid_o,
    output idscp_pkg::retire_t                                                 rec_o,
    input  logic                                                               rec_take_i,
    output idscp_pkg::err_event_t                                              ev_o,
    input  logic                                                               ev_take_i,
    // Error injection: [h][InjRcvLog] into the log, [h][InjRcvCkpt] into the checkpoint file,
    // [h][InjRcvCsr] into the checkpoint CSR words of each hart; done pulses in the cycle of the
    // write that takes the flip
    input  idscp_pkg::inj_ctrl_t      [N-1:0][       idscp_pkg::NumInjRcv-1:0] inj_i,
    output logic                      [N-1:0][       idscp_pkg::NumInjRcv-1:0] inj_done_o,
    // Memory self-test (Cfg.mbist; the input defaults to idle): broadcast request, responses of
    // hart h's checkpoint file (2 * (h - 1)) and log (2 * (h - 1) + 1)
    input  idscp_pkg::mbist_req_t                                              bist_req_i = '0,
    output idscp_pkg::mbist_rsp_t     [N-1:0][                            1:0] bist_rsp_o
);

  import idscp_pkg::*;
  import idscp_cmp_pkg::*;
  import idscp_rcv_pkg::*;

  `IDSCP_STATIC_ASSERT(g_cfg_check, idscp_cfg_pkg::cfg_check(Cfg) && Cfg.recovery,
                       "idscp_rcv_top: needs a legal Cfg with recovery")

  localparam int unsigned L = Cfg.rcv_log_entries;
  localparam int unsigned S = rcv_store_entries(L);
  localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1;

  localparam int unsigned P = N / 2;
  localparam int unsigned EvN = Cfg.rtm ? (N + P) : N;
  localparam int unsigned EvIdxW = (EvN > 1) ? $clog2(EvN) : 1;

  logic [N-1:0] enable;
  logic [RcvIntervalW-1:0] interval;
  logic [N-1:0] wdt_enable;
  rcv_status_t [N-1:0] status;
  // Redundant-thread registers: pair bits, a write changing a bit, pair state for the window.
  logic [(P>0?P : 1)-1:0] rtm_on;
  logic [(P>0?P : 1)-1:0] rtm_chg;
  logic [(P>0?P : 1)-1:0] rtm_stopped;
  rtm_status_t [(P>0?P : 1)-1:0] rtm_status;

  idscp_rcv_regs #(
      .NumHarts  (N),
      .LogEntries(L),
      .RtmEn     (Cfg.rtm),
      .NumPairs  ((P > 0) ? P : 1)
  ) u_regs (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .re_i         (win_re_i),
      .we_i         (win_we_i),
      .addr_i       (win_addr_i),
      .wdata_i      (win_wdata_i),
      .strb_i       (win_strb_i),
      .rdata_o      (win_rdata_o),
      .error_o      (win_error_o),
      .enable_o     (enable),
      .interval_o   (interval),
      .wdt_enable_o (wdt_enable),
      .status_i     (status),
      .rtm_on_o     (rtm_on),
      .rtm_chg_o    (rtm_chg),
      .rtm_stopped_i(rtm_stopped),
      .rtm_status_i (rtm_status)
  );

  // ------------------------------------------------------------------ harts
  logic [N-1:0] rel_valid;
  rcv_st_t [N-1:0] rel_st;
  logic [N-1:0] rel_gnt;
  logic [IdxW-1:0] rel_idx;
  logic [N-1:0] ld_overlap;
  logic [N-1:0] rec_req;
  retire_t [N-1:0] rec;
  logic [N-1:0] rec_gnt;
  logic [IdxW-1:0] rec_idx;

  // Inputs of the units (a pair routes its triggers to the trailing hart) and their outputs
  // before the pair's overrides of the leading hart.
  logic [N-1:0] u_enable;
  logic [N-1:0] u_quiesce;
  logic [N-1:0] u_perr;
  logic [N-1:0] u_cmd;
  logic [N-1:0] u_wdt_to;
  logic [N-1:0] u_wdt_en;
  logic [N-1:0] u_mis;
  logic [N-1:0] u_hold;
  logic [N-1:0] u_lead;
  logic [N-1:0] u_lead_bnd;
  logic [N-1:0] u_lead_cmp;
  logic [N-1:0] u_lead_discard;
  logic [N-1:0] u_led;
  logic [N-1:0] u_pair_bnd;
  logic [N-1:0] u_pair_pre;
  logic [N-1:0] u_pair_perf;
  logic [N-1:0] u_busy;
  logic [N-1:0] u_stall;
  logic [N-1:0] u_kill;
  logic [N-1:0] u_restoring;
  logic [N-1:0] u_stop;
  logic [N-1:0] u_hold_halt;
  logic [N-1:0] u_rf_we;
  logic [N-1:0][4:0] u_rf_waddr;
  word_t [N-1:0] u_rf_wdata;
  logic [N-1:0] u_redir_req;
  addr_t [N-1:0] u_redir_pc;
  logic [N-1:0] u_rec_req;
  retire_t [N-1:0] u_rec;
  logic [N-1:0] u_ev_valid;
  rcv_event_t [N-1:0] u_ev;
  rcv_pair_info_t [N-1:0] info;
  // Events of all sources (the units, and the pairs with Cfg.rtm)
  logic [EvN-1:0] ev_valid;
  err_event_t [EvN-1:0] ev_all;
  logic [EvN-1:0] ev_gnt;
  logic [EvIdxW-1:0] ev_idx;

  // Checkpoint CSR words of each hart (idscp_rcv_csr_ckpt)
  logic [N-1:0] c_rs;
  logic [N-1:0] c_we;
  rcv_csr_t [N-1:0] c_csr;
  logic [N-1:0] c_ce;
  logic [N-1:0] c_de;
  logic [N-1:0][2:0] c_word;

  for (genvar h = 0; h < N; h++) begin : g_hart
    logic st_mine;
    assign st_mine = st_valid_i && (st_i.hart == hart_id_t'(h + 1));

    idscp_rcv_hart #(
        .LogEntries  (L),
        .StEntries   (S),
        .MbistEn     (Cfg.mbist),
        .MbistCkptIdx(idscp_mbist_pkg::rcv_array(h + 1, 1'b0)),
        .MbistLogIdx (idscp_mbist_pkg::rcv_array(h + 1, 1'b1))
    ) u_hart (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .enable_i      (u_enable[h]),
        .interval_i    (interval),
        .wdt_enable_i  (u_wdt_en[h]),
        .restart_i     (restart_i[h]),
        .quiesce_i     (u_quiesce[h]),
        .halted_i      (halted_i[h]),
        .parked_i      (parked_i[h]),
        .walk_we_i     (walk_we_i[h]),
        .walk_addr_i   (walk_addr_i[h]),
        .redir_gnt_i   (redir_gnt_i[h]),
        .redir_pc_i    (redir_pc_i[h]),
        .rec_i         (rec_i[h]),
        .rec_next_pc_i (rec_next_pc_i),
        .rec_cpl_i     (rec_cpl_i),
        .rec_end_i     (rec_end_i),
        .park_i        (park_i[h]),
        .perr_i        (u_perr[h]),
        .perr_reg_i    (perr_reg_i),
        .wdt_timeout_i (u_wdt_to[h]),
        .cmd_i         (u_cmd[h]),
        .mismatch_i    (u_mis[h]),
        .hold_trig_i   (u_hold[h]),
        .lead_i        (u_lead[h]),
        .lead_bnd_i    (u_lead_bnd[h]),
        .lead_cmp_i    (u_lead_cmp[h]),
        .lead_discard_i(u_lead_discard[h]),
        .led_i         (u_led[h]),
        .pair_bnd_i    (u_pair_bnd[h]),
        .pair_pre_i    (u_pair_pre[h]),
        .pair_perf_i   (u_pair_perf[h]),
        .log_we_i      (log_we_i[h]),
        .log_rd_i      (log_rd_i[h]),
        .log_data_i    (log_data_i[h]),
        .st_push_i     (st_mine),
        .st_i          (st_i),
        .rel_valid_o   (rel_valid[h]),
        .rel_st_o      (rel_st[h]),
        .rel_ready_i   (rel_ready_i && rel_gnt[h]),
        .ld_dword_i    (ld_i.dword),
        .ld_be_i       (ld_i.be),
        .ld_overlap_o  (ld_overlap[h]),
        .active_o      (active_o[h]),
        .busy_o        (u_busy[h]),
        .stall_o       (u_stall[h]),
        .kill_o        (u_kill[h]),
        .restoring_o   (u_restoring[h]),
        .stop_o        (u_stop[h]),
        .hold_halt_o   (u_hold_halt[h]),
        .rf_we_o       (u_rf_we[h]),
        .rf_waddr_o    (u_rf_waddr[h]),
        .rf_wdata_o    (u_rf_wdata[h]),
        .redir_req_o   (u_redir_req[h]),
        .redir_pc_o    (u_redir_pc[h]),
        .rec_req_o     (u_rec_req[h]),
        .rec_o         (u_rec[h]),
        .rec_take_i    (rec_take_i && rec_gnt[h]),
        .ev_valid_o    (u_ev_valid[h]),
        .ev_o          (u_ev[h]),
        .ev_take_i     (ev_take_i && ev_gnt[h]),
        .ck_first_o    (c_rs[h]),
        .csr_ce_i      (c_ce[h]),
        .csr_de_i      (c_de[h]),
        .csr_word_i    (c_word[h]),
        .status_o      (status[h]),
        .log_inj_i     (inj_i[h][InjRcvLog]),
        .log_inj_done_o(inj_done_o[h][InjRcvLog]),
        .ck_inj_i      (inj_i[h][InjRcvCkpt]),
        .ck_inj_done_o (inj_done_o[h][InjRcvCkpt]),
        .pair_o        (info[h]),
        .bist_req_i    (bist_req_i),
        .bist_rsp_o    (bist_rsp_o[h])
    );

    idscp_rcv_csr_ckpt u_csr_ckpt (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .restart_i (restart_i[h]),
        .csr_i     (csr_i[h]),
        .chg_i     (csr_chg_i[h]),
        .bnd_i     (info[h].bnd),
        .pre_i     (info[h].bnd && u_pair_pre[h] && rec_i[h]),
        .rs_i      (c_rs[h]),
        .we_o      (c_we[h]),
        .csr_o     (c_csr[h]),
        .ce_o      (c_ce[h]),
        .de_o      (c_de[h]),
        .word_o    (c_word[h]),
        .inj_i     (inj_i[h][InjRcvCsr]),
        .inj_done_o(inj_done_o[h][InjRcvCsr])
    );
  end

  // CSR restore writes: each hart's own; the leading hart of a pair in redundant mode takes the
  // trailing hart's, which holds the pair's checkpoint (its own copy is not used). As for the
  // register restore, the pair bit selects the write enable only; the data are selected by the
  // leading hart's own write (none in redundant mode, an assertion below).
  always_comb begin
    csr_we_o = c_we;
    csr_o = c_csr;
    if (Cfg.rtm) begin
      for (int unsigned p = 0; p < P; p++) begin
        if (!c_we[2*p]) begin
          csr_o[2*p] = c_csr[2*p+1];
        end
        if (rtm_on[p]) begin
          csr_we_o[2*p] = c_we[2*p+1];
        end
      end
    end
  end

  // ------------------------------------------------------------------ events of all sources
  // The units' events (ERR_SRC_RCV) and, with Cfg.rtm, the pairs' mismatch events
  // (ERR_SRC_RTM), round-robin; each waits in its register until taken.

  for (genvar h = 0; h < N; h++) begin : g_ev
    assign ev_all[h] = '{
            valid: u_ev_valid[h],
            src: ERR_SRC_RCV,
            sev: u_ev[h].sev,
            hart: hart_id_t'(h + 1),
            addr: u_ev[h].addr,
            syndrome: u_ev[h].syndrome
        };
    assign ev_valid[h] = u_ev_valid[h];
  end

  // ------------------------------------------------------------------ redundant-thread pairs
  if (Cfg.rtm) begin : g_rtm
    logic [P-1:0] p_l_stall;
    logic [P-1:0] p_t_stall;
    logic [P-1:0] p_l_busy;
    logic [P-1:0] p_lead_cmp;
    logic [P-1:0] p_lead_bnd;
    logic [P-1:0] p_hold;
    logic [P-1:0] p_l_rec_req;
    retire_t [P-1:0] p_l_rec;
    logic [P-1:0] p_l_redir_req;
    addr_t [P-1:0] p_l_redir_pc;
    logic [P-1:0] p_l_restoring;
    logic [P-1:0] p_l_csr_load;
    rtm_wflag_t [P-1:0] p_wflag;
    logic [P-1:0] p_l_busy_hold;
    logic [P-1:0] p_pair_bnd;
    logic [P-1:0] p_pair_pre;
    logic [P-1:0] p_pair_perf;
    logic [P-1:0] p_cu_mis;

    for (genvar p = 0; p < P; p++) begin : g_pair
      localparam int unsigned Li = 2 * p;
      localparam int unsigned Ti = 2 * p + 1;

      // The leading hart's busy flag without the pair's kill and restore terms (the trailing
      // hart's kill depends on the trigger hold, which reads this flag).
      assign p_l_busy_hold[p] = u_busy[Li] || p_l_busy[p];

      idscp_rcv_pair #(
          .LvqEntries(Cfg.rtm_lvq_entries),
          .ScqEntries(Cfg.rtm_scq_entries),
          .LeadIdx   (Li),
          .LogEntries(L)
      ) u_pair (
          .clk_i          (clk_i),
          .rst_ni         (rst_ni),
          .on_i           (rtm_on[p]),
          .ctrl_chg_i     (rtm_chg[p]),
          .interval_i     (interval),
          .restart_i      ({restart_i[Ti], restart_i[Li]}),
          .l_quiesce_req_i(quiesce_req_i[Li]),
          .l_parked_i     (parked_i[Li]),
          .l_busy_i       (p_l_busy_hold[p]),
          .l_info_i       (info[Li]),
          .t_info_i       (info[Ti]),
          .t_ckpt_pc_i    (status[Ti].ckpt_pc),
          .t_kill_i       (u_kill[Ti]),
          .t_restoring_i  (u_restoring[Ti]),
          .t_inflight_i   (inflight_i[Ti]),
          .w_i            (rtm_w_i),
          .t_mis_take_i   (rtm_mis_i[Ti]),
          .t_perr_i       (perr_i[Ti]),
          .m_i            (rtm_m_i),
          .wflag_o        (p_wflag[p]),
          .l_stall_o      (p_l_stall[p]),
          .t_stall_o      (p_t_stall[p]),
          .l_pair_busy_o  (p_l_busy[p]),
          .lead_cmp_o     (p_lead_cmp[p]),
          .lead_bnd_o     (p_lead_bnd[p]),
          .hold_trig_o    (p_hold[p]),
          .pair_bnd_o     (p_pair_bnd[p]),
          .pair_pre_o     (p_pair_pre[p]),
          .pair_perf_o    (p_pair_perf[p]),
          .cu_mis_o       (p_cu_mis[p]),
          .l_rec_req_o    (p_l_rec_req[p]),
          .l_rec_o        (p_l_rec[p]),
          .l_rec_take_i   (rec_take_i && rec_gnt[Li]),
          .t_redir_req_i  (u_redir_req[Ti]),
          .t_redir_pc_i   (u_redir_pc[Ti]),
          .l_redir_req_o  (p_l_redir_req[p]),
          .l_redir_pc_o   (p_l_redir_pc[p]),
          .l_redir_gnt_i  (redir_gnt_i[Li]),
          .l_restoring_o  (p_l_restoring[p]),
          .l_csr_load_o   (p_l_csr_load[p]),
          .ev_valid_o     (ev_valid[N+p]),
          .ev_o           (ev_all[N+p]),
          .ev_take_i      (ev_take_i && ev_gnt[N+p]),
          .status_o       (rtm_status[p])
      );

      // A write changing the pair's bit needs both harts stopped and their units idle.
      assign rtm_stopped[p] = idle_i[Li] && idle_i[Ti] && !busy_o[Li] && !busy_o[Ti];
    end

    // Unit inputs: each hart's own, but in redundant mode the trailing hart takes the pair's
    // triggers and declares the pair's commit points only, and the leading hart is led.
    always_comb begin
      u_enable = enable;
      u_quiesce = quiesce_i;
      u_perr = perr_i;
      u_cmd = cmd_i;
      u_wdt_to = wdt_timeout_i;
      u_wdt_en = wdt_enable;
      u_mis = mismatch_i;
      u_hold = '0;
      for (int unsigned p = 0; p < P; p++) begin
        if (rtm_on[p]) begin
          u_enable[2*p] = 1'b1;
          u_enable[2*p+1] = 1'b1;
          u_perr[2*p] = 1'b0;
          u_cmd[2*p] = 1'b0;
          u_wdt_to[2*p] = 1'b0;
          u_mis[2*p] = 1'b0;
          u_perr[2*p+1] = perr_i[2*p+1] || perr_i[2*p];
          u_cmd[2*p+1] = cmd_i[2*p+1] || cmd_i[2*p];
          u_wdt_to[2*p+1] = (wdt_timeout_i[2*p+1] && wdt_enable[2*p+1]) ||
                            (wdt_timeout_i[2*p] && wdt_enable[2*p]);
          u_wdt_en[2*p+1] = 1'b1;
          u_mis[2*p+1] = mismatch_i[2*p+1] || rtm_mis_i[2*p+1] || p_cu_mis[p];
          u_hold[2*p+1] = p_hold[p];
        end
      end
    end

    // The leading hart's unit follows the trailing hart's commit points and discards.
    always_comb begin
      u_lead = '0;
      u_lead_bnd = '0;
      u_lead_cmp = '0;
      u_lead_discard = '0;
      u_led = '0;
      u_pair_bnd = '0;
      u_pair_pre = '0;
      u_pair_perf = '0;
      for (int unsigned p = 0; p < P; p++) begin
        if (rtm_on[p]) begin
          u_led[2*p+1] = 1'b1;
          u_pair_bnd[2*p+1] = p_pair_bnd[p];
          u_pair_pre[2*p+1] = p_pair_pre[p];
          u_pair_perf[2*p+1] = p_pair_perf[p];
          u_lead[2*p] = 1'b1;
          u_lead_bnd[2*p] = p_lead_bnd[p];
          u_lead_cmp[2*p] = p_lead_cmp[p];
          // Not in a push cycle (the quiesce of a restart discards again in the next cycle).
          u_lead_discard[2*p] = info[2*p+1].discard ||
                                (quiesce_req_i[2*p] && !(st_valid_i &&
                                                         (st_i.hart == hart_id_t'(2 * p + 1))));
        end
      end
    end

    // Outputs: the leading hart of a pair in redundant mode follows the trailing hart's kill,
    // restore writes, stop and redirect, with its own record. The pair bit selects the control
    // bits only; the restore data, the redirect PC and the record are selected by the leading
    // hart's own request (its unit requests none in redundant mode, an assertion below), so that
    // the pair bit's flop drives few loads.
    always_comb begin
      busy_o = u_busy;
      stall_o = u_stall;
      kill_o = u_kill;
      restoring_o = u_restoring;
      stop_o = u_stop;
      hold_halt_o = u_hold_halt;
      rf_we_o = u_rf_we;
      rf_waddr_o = u_rf_waddr;
      rf_wdata_o = u_rf_wdata;
      redir_req_o = u_redir_req;
      redir_pc_o = u_redir_pc;
      rec_req = u_rec_req;
      rec = u_rec;
      rtm_trail_o = '0;
      rtm_wflag_o = '0;
      csr_load_o = '0;
      pop_hold_o = '0;
      perr_ok_o = active_o;
      for (int unsigned p = 0; p < P; p++) begin
        if (!u_rf_we[2*p]) begin
          rf_waddr_o[2*p] = u_rf_waddr[2*p+1];
          rf_wdata_o[2*p] = u_rf_wdata[2*p+1];
        end
        if (!u_redir_req[2*p]) begin
          redir_pc_o[2*p] = p_l_redir_pc[p];
        end
        if (!u_rec_req[2*p]) begin
          rec[2*p] = p_l_rec[p];
        end
        if (rtm_on[p]) begin
          busy_o[2*p] = p_l_busy_hold[p] || u_kill[2*p+1] || p_l_restoring[p];
          stall_o[2*p] = u_stall[2*p] || p_l_stall[p];
          stall_o[2*p+1] = u_stall[2*p+1] || p_t_stall[p];
          kill_o[2*p] = u_kill[2*p+1];
          restoring_o[2*p] = p_l_restoring[p];
          stop_o[2*p] = u_stop[2*p+1];
          hold_halt_o[2*p] = u_hold_halt[2*p+1] || p_l_restoring[p];
          rf_we_o[2*p] = u_rf_we[2*p+1];
          redir_req_o[2*p] = p_l_redir_req[p];
          rec_req[2*p] = p_l_rec_req[p];
          rtm_trail_o[2*p+1] = 1'b1;
          rtm_wflag_o[2*p+1] = p_wflag[p];
          csr_load_o[2*p] = p_l_csr_load[p];
          pop_hold_o[2*p] = busy_o[2*p];
          perr_ok_o[2*p] = active_o[2*p] && info[2*p+1].can_take;
        end
      end
    end

    // The leading hart's unit takes no trigger in redundant mode: no restore write (of its
    // registers or CSRs), redirect or record of its own (the data selects rely on it).
    for (genvar p = 0; p < P; p++) begin : g_lead_checks
      `IDSCP_ASSERT(
          a_lead_no_own_rollback,
          rtm_on[p] |-> !(u_rf_we[2*p] || c_we[2*p] || u_redir_req[2*p] || u_rec_req[2*p]), clk_i,
          rst_ni)
    end
  end else begin : g_no_rtm
    assign u_enable = enable;
    assign u_quiesce = quiesce_i;
    assign u_perr = perr_i;
    assign u_cmd = cmd_i;
    assign u_wdt_to = wdt_timeout_i;
    assign u_wdt_en = wdt_enable;
    assign u_mis = mismatch_i;
    assign u_hold = '0;
    assign u_lead = '0;
    assign u_lead_bnd = '0;
    assign u_lead_cmp = '0;
    assign u_lead_discard = '0;
    assign u_led = '0;
    assign u_pair_bnd = '0;
    assign u_pair_pre = '0;
    assign u_pair_perf = '0;
    assign busy_o = u_busy;
    assign stall_o = u_stall;
    assign kill_o = u_kill;
    assign restoring_o = u_restoring;
    assign stop_o = u_stop;
    assign hold_halt_o = u_hold_halt;
    assign rf_we_o = u_rf_we;
    assign rf_waddr_o = u_rf_waddr;
    assign rf_wdata_o = u_rf_wdata;
    assign redir_req_o = u_redir_req;
    assign redir_pc_o = u_redir_pc;
    assign rec_req = u_rec_req;
    assign rec = u_rec;
    assign rtm_trail_o = '0;
    assign rtm_wflag_o = '0;
    assign csr_load_o = '0;
    assign pop_hold_o = '0;
    assign perr_ok_o = active_o;
    assign rtm_stopped = '0;
    assign rtm_status = '0;
    logic unused_rtm;
    assign unused_rtm = ^{quiesce_req_i, idle_i, inflight_i, rtm_w_i, rtm_m_i, rtm_mis_i,
                          rtm_on, rtm_chg, info};
  end

  // ------------------------------------------------------------------ release arbiter
  // The grant moves only when the store buffer takes the store, so the presented store is held.
  idscp_rr_arb #(
      .N(N)
  ) u_rel_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (rel_valid),
      .advance_i(rel_ready_i && rel_valid_o),
      .gnt_o    (rel_gnt),
      .gnt_idx_o(rel_idx)
  );

  assign rel_valid_o = |rel_valid;
  assign rel_st_o = rel_st[rel_idx];

  // ------------------------------------------------------------------ load lookup
  always_comb begin
    ld_overlap_o = 1'b0;
    for (int unsigned h = 0; h < N; h++) begin
      if (ld_i.hart == hart_id_t'(h + 1)) begin
        ld_overlap_o = ld_overlap[h];
      end
    end
  end

  // ------------------------------------------------------------------ records and events
  idscp_rr_arb #(
      .N(N)
  ) u_rec_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (rec_req),
      .advance_i(rec_take_i),
      .gnt_o    (rec_gnt),
      .gnt_idx_o(rec_idx)
  );

  always_comb begin
    rec_o = rec[rec_idx];
    rec_o.hart = hart_id_t'(rec_idx) + hart_id_t'(1);
  end
  assign rec_valid_o = |rec_req;

  idscp_rr_arb #(
      .N(EvN)
  ) u_ev_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (ev_valid),
      .advance_i(ev_take_i),
      .gnt_o    (ev_gnt),
      .gnt_idx_o(ev_idx)
  );

  always_comb begin
    ev_o = ev_all[ev_idx];
    ev_o.valid = |ev_valid;
  end

  `IDSCP_ASSERT_ONEHOT0(a_rel_gnt_onehot0, rel_gnt, clk_i, rst_ni)
  `IDSCP_ASSERT(a_rel_gnt_req, rel_valid_o |-> ((rel_gnt & rel_valid) != '0), clk_i, rst_ni)
  `IDSCP_ASSERT(a_rec_gnt_req, rec_valid_o |-> ((rec_gnt & rec_req) != '0), clk_i, rst_ni)
  `IDSCP_ASSERT(a_ev_gnt_req, ev_o.valid |-> ((ev_gnt & ev_valid) != '0), clk_i, rst_ni)

endmodule
