// idscp_cmp_core: the compute core: front end, pipeline, instruction cache and load-store unit
// with the data cache, for Cfg.num_cmp_harts fine-grained multithreaded harts.
// Pipeline F1 F2 (front end, I-cache) D X M W (pipeline, load-store unit). The run controller's
// per-hart epoch goes to every unit that issues memory requests, so that responses of a
// restarted hart are dropped. Outward ports: two TCM ports (fetch, data), four memory ports
// (I-cache refill, D-cache fill, store buffer, uncached loads), the shared register segment, the
// hart fast page with the context queue's peek and pop, per-hart run control, interrupts, debug,
// retire and error events, error injection into the caches and register files, the
// reservation clear of a trap, and the performance-monitor events of the units outside the core.
`include "idscp_assert.svh"

module idscp_cmp_core #(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain
) (
    input logic clk_i,
    input logic rst_ni,
    // Scan test: forces the clock gates open (Cfg.clock_gating)
    input logic test_en_i = 1'b0,
    // Run control (index h = hart id - 1)
    input idscp_pkg::rc_ctrl_t [Cfg.num_cmp_harts-1:0] rc_ctrl_i,
    output idscp_pkg::rc_status_t [Cfg.num_cmp_harts-1:0] rc_status_o,
    // Interrupts and time
    input idscp_pkg::hart_irq_t [Cfg.num_cmp_harts-1:0] irq_i,
    input logic [63:0] mtime_i,
    output logic [Cfg.num_cmp_harts-1:0] bus_err_o,
    // Debug access
    input idscp_pkg::dbg_req_t [Cfg.num_cmp_harts-1:0] dbg_req_i,
    output idscp_pkg::dbg_rsp_t [Cfg.num_cmp_harts-1:0] dbg_rsp_o,
    input idscp_pkg::dbg_trigger_t [idscp_pkg::NumTriggers-1:0][Cfg.num_cmp_harts-1:0] dbg_trig_i,
    // Retire and error events
    output idscp_pkg::retire_t retire_o,
    output idscp_pkg::err_event_t err_ic_o,
    output idscp_pkg::err_event_t err_dc_o,
    output idscp_pkg::err_event_t err_rf_o,
    output idscp_pkg::err_event_t err_fw_o,
    // Error injection (idscp_pkg::inj_ctrl_t) and done pulses
    input idscp_pkg::inj_ctrl_t ic_data_inj_i,
    input idscp_pkg::inj_ctrl_t ic_tag_inj_i,
    input idscp_pkg::inj_ctrl_t dc_data_inj_i,
    input idscp_pkg::inj_ctrl_t dc_tag_inj_i,
    input idscp_pkg::inj_ctrl_t [Cfg.num_cmp_harts-1:0] rf_inj_i,
    output logic ic_data_inj_done_o,
    output logic ic_tag_inj_done_o,
    output logic dc_data_inj_done_o,
    output logic dc_tag_inj_done_o,
    output logic [Cfg.num_cmp_harts-1:0] rf_inj_done_o,
    // Error injection into the recovery unit's arrays (Cfg.recovery; the input defaults to
    // disarmed): [h][InjRcvLog] the log, [h][InjRcvCkpt] the checkpoint file, [h][InjRcvCsr] the
    // checkpoint CSR words of hart h + 1, and done pulses
    input idscp_pkg::inj_ctrl_t [Cfg.num_cmp_harts-1:0][idscp_pkg::NumInjRcv-1:0] rcv_inj_i = '0,
    output logic [Cfg.num_cmp_harts-1:0][idscp_pkg::NumInjRcv-1:0] rcv_inj_done_o,
    // D-cache store-update merge corrections
    output idscp_pkg::err_event_t err_dc_upd_o,
    // Context queue hit path (index hart id - 1)
    input idscp_pkg::ctq_peek_t [Cfg.num_cmp_harts-1:0] ctq_peek_i,
    output logic ctq_pop_valid_o,
    output idscp_pkg::hart_id_t ctq_pop_hart_o,
    // Reservation clear on a trap, one-cycle pulse (index hart id - 1)
    output logic [Cfg.num_cmp_harts-1:0] resv_clear_o,
    // Configuration
    input idscp_pkg::seg_attr_t [idscp_pkg::NumSegments-1:0] seg_attr_i,
    input idscp_pkg::fw_window_t fw_window_i,
    input logic ic_enable_i,
    input logic ic_invalidate_i,
    // I-cache check walk: command pulse and busy
    input logic ic_check_i,
    output logic ic_check_busy_o,
    input logic dc_enable_i,
    input logic dc_invalidate_i,
    input logic prefetch_enable_i,
    // Write-back D-cache controls (Cfg.wb_dcache): clean-all, flush-all, busy, scrubber
    input logic dc_clean_all_i,
    input logic dc_flush_all_i,
    output logic dc_maint_busy_o,
    input logic dc_scrub_enable_i,
    input logic [15:0] dc_scrub_period_i,
    // TCM port: instruction fetch (ITCM)
    output logic tcmi_req_valid_o,
    input logic tcmi_req_ready_i,
    output idscp_pkg::tcm_req_t tcmi_req_o,
    input logic tcmi_rsp_valid_i,
    input idscp_pkg::tcm_rsp_t tcmi_rsp_i,
    // TCM port: data (ITCM read, DTCM, atomics)
    output logic tcmd_req_valid_o,
    input logic tcmd_req_ready_i,
    output idscp_pkg::tcm_req_t tcmd_req_o,
    input logic tcmd_rsp_valid_i,
    input idscp_pkg::tcm_rsp_t tcmd_rsp_i,
    // Memory port: I-cache refill
    output logic icm_req_valid_o,
    input logic icm_req_ready_i,
    output idscp_pkg::mem_req_t icm_req_o,
    input logic icm_rsp_valid_i,
    input idscp_pkg::mem_rsp_t icm_rsp_i,
    // Memory port: D-cache fill and prefetch
    output logic fill_req_valid_o,
    input logic fill_req_ready_i,
    output idscp_pkg::mem_req_t fill_req_o,
    input logic fill_rsp_valid_i,
    input idscp_pkg::mem_rsp_t fill_rsp_i,
    // Memory port: store buffer
    output logic sb_req_valid_o,
    input logic sb_req_ready_i,
    output idscp_pkg::mem_req_t sb_req_o,
    input logic sb_rsp_valid_i,
    input idscp_pkg::mem_rsp_t sb_rsp_i,
    // Memory port: uncached (device) loads
    output logic unc_req_valid_o,
    input logic unc_req_ready_i,
    output idscp_pkg::mem_req_t unc_req_o,
    input logic unc_rsp_valid_i,
    input idscp_pkg::mem_rsp_t unc_rsp_i,
    // Register bus: shared segment
    output logic rb_req_valid_o,
    input logic rb_req_ready_i,
    output idscp_pkg::rb_req_t rb_req_o,
    input logic rb_rsp_valid_i,
    input idscp_pkg::rb_rsp_t rb_rsp_i,
    // Hart fast page
    output logic fp_req_valid_o,
    input logic fp_req_ready_i,
    output idscp_pkg::rb_req_t fp_req_o,
    input logic fp_rsp_valid_i,
    input idscp_pkg::fp_rsp_t fp_rsp_i,
    // Compute-core register block (private segment; Cfg.recovery or Cfg.zihpm)
    input logic reg_req_valid_i,
    output logic reg_req_ready_o,
    input idscp_pkg::rb_req_t reg_req_i,
    output logic reg_rsp_valid_o,
    output idscp_pkg::rb_rsp_t reg_rsp_o,
    // Performance-monitor events from outside the core, registered at their units (Cfg.zihpm)
    input idscp_cmp_pkg::hpm_ext_t [Cfg.num_cmp_harts-1:0] hpm_ext_i,
    // Watchdog stage-1 time-out level per hart (recovery unit, Cfg.recovery)
    input logic [Cfg.num_cmp_harts-1:0] wdt_timeout_i = '0,
    // Memory self-test (Cfg.mbist; the input defaults to idle): broadcast request; responses of
    // the I-cache, D-cache and recovery arrays at their array indices, 0 elsewhere
    input idscp_pkg::mbist_req_t bist_req_i = '0,
    output idscp_pkg::mbist_rsp_t [idscp_mbist_pkg::NumMbistArrays-1:0] bist_rsp_o
);

  import idscp_pkg::*;
  import idscp_cmp_pkg::*;

  localparam int unsigned NumHarts = Cfg.num_cmp_harts;

  // Memory self-test responses of the units.
  idscp_pkg::mbist_rsp_t [3:0] ic_bist_rsp;
  idscp_pkg::mbist_rsp_t [7:0] dc_bist_rsp;
  idscp_pkg::mbist_rsp_t [2*NumHarts-1:0] rcv_bist_rsp;

  `IDSCP_STATIC_ASSERT(gen_cfg_check, idscp_cfg_pkg::cfg_check(Cfg), "illegal configuration")

  // ------------------------------- front end <-> pipeline ----------------------------------
  logic [NumHarts-1:0] insn_valid;
  fe_insn_t [NumHarts-1:0] insn;
  logic [NumHarts-1:0] insn_pop;
  logic [NumHarts-1:0] fetch_en;
  fe_redirect_t redirect_x;
  fe_redirect_t redirect_w;
  fe_update_t update;
  logic [NumHarts-1:0] fe_idle;
  epoch_t [NumHarts-1:0] epoch;

  logic [NumHarts-1:0] restart;

  for (genvar h = 0; h < NumHarts; h++) begin : gen_epoch
    assign epoch[h]   = rc_ctrl_i[h].epoch;
    assign restart[h] = rc_ctrl_i[h].restart;
  end

  // ------------------------------- recovery unit <-> store buffer -------------------------
  // A rollback kill of a hart cancels its parked request in the load-store unit as a restart
  // does.
  logic [NumHarts-1:0] rcv_kill;
  logic [NumHarts-1:0] rcv_hold;
  logic [NumHarts-1:0] rcv_busy;
  logic rcv_st_valid;
  rcv_st_t rcv_st;
  logic rcv_rel_valid;
  rcv_st_t rcv_rel;
  logic rcv_rel_ready;
  rcv_ld_t rcv_ld;
  logic rcv_ld_overlap;
  logic [NumHarts-1:0] rtm_pop_hold;

  // ------------------------------- fetch unit <-> load-store unit (FENCE.I) ---------------
  logic ic_invalidate_busy;
  logic fence_i_invalidate;

  // ------------------------------- pipeline <-> load-store unit ----------------------------
  logic lsu_req_valid;
  logic lsu_req_ready;
  lsu_req_t lsu_req;
  logic lsu_req_slot;  // no instruction behind this request: its response may take two cycles
  logic lsu_rsp_valid;
  lsu_rsp_t lsu_rsp;
  logic lsu_rsp_next;  // the response of this W load follows in the next cycle (TCM data)
  logic lsu_commit_valid;
  lsu_commit_t lsu_commit;
  logic lsu_cpl_valid;
  logic lsu_cpl_ready;
  lsu_cpl_t lsu_cpl;
  logic [NumHarts-1:0] lsu_flush;
  logic [NumHarts-1:0] lsu_idle;

  // ------------------------------- performance-monitor taps --------------------------------
  fe_hpm_t [NumHarts-1:0] hpm_fe;
  dc_hpm_t [NumHarts-1:0] hpm_dc;
  logic hpm_dc_sb_full;

  idscp_cmp_fetch #(
      .Cfg(Cfg)
  ) u_fetch (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .test_en_i           (test_en_i),
      .fetch_en_i          (fetch_en),
      .redirect_x_i        (redirect_x),
      .redirect_w_i        (redirect_w),
      .update_i            (update),
      .insn_valid_o        (insn_valid),
      .insn_o              (insn),
      .insn_pop_i          (insn_pop),
      .idle_o              (fe_idle),
      .seg_attr_i          (seg_attr_i),
      .epoch_i             (epoch),
      .ic_enable_i         (ic_enable_i),
      .ic_invalidate_i     (ic_invalidate_i),
      .ic_check_i          (ic_check_i),
      .ic_check_busy_o     (ic_check_busy_o),
      .fence_i_invalidate_i(fence_i_invalidate),
      .ic_invalidate_busy_o(ic_invalidate_busy),
      .tcm_req_valid_o     (tcmi_req_valid_o),
      .tcm_req_ready_i     (tcmi_req_ready_i),
      .tcm_req_o           (tcmi_req_o),
      .tcm_rsp_valid_i     (tcmi_rsp_valid_i),
      .tcm_rsp_i           (tcmi_rsp_i),
      .mem_req_valid_o     (icm_req_valid_o),
      .mem_req_ready_i     (icm_req_ready_i),
      .mem_req_o           (icm_req_o),
      .mem_rsp_valid_i     (icm_rsp_valid_i),
      .mem_rsp_i           (icm_rsp_i),
      .err_o               (err_ic_o),
      .inj_data_i          (ic_data_inj_i),
      .inj_tag_i           (ic_tag_inj_i),
      .inj_data_done_o     (ic_data_inj_done_o),
      .inj_tag_done_o      (ic_tag_inj_done_o),
      .hpm_o               (hpm_fe),
      .bist_req_i          (bist_req_i),
      .bist_rsp_o          (ic_bist_rsp)
  );

  idscp_cp_top #(
      .Cfg(Cfg)
  ) u_cp (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .test_en_i         (test_en_i),
      .insn_valid_i      (insn_valid),
      .insn_i            (insn),
      .insn_pop_o        (insn_pop),
      .fetch_en_o        (fetch_en),
      .redirect_x_o      (redirect_x),
      .redirect_w_o      (redirect_w),
      .update_o          (update),
      .fe_idle_i         (fe_idle),
      .lsu_req_valid_o   (lsu_req_valid),
      .lsu_req_ready_i   (lsu_req_ready),
      .lsu_req_o         (lsu_req),
      .lsu_req_slot_o    (lsu_req_slot),
      .lsu_rsp_valid_i   (lsu_rsp_valid),
      .lsu_rsp_i         (lsu_rsp),
      .lsu_rsp_next_i    (lsu_rsp_next),
      .lsu_commit_valid_o(lsu_commit_valid),
      .lsu_commit_o      (lsu_commit),
      .lsu_cpl_valid_i   (lsu_cpl_valid),
      .lsu_cpl_ready_o   (lsu_cpl_ready),
      .lsu_cpl_i         (lsu_cpl),
      .lsu_flush_o       (lsu_flush),
      .lsu_idle_i        (lsu_idle),
      .rc_ctrl_i         (rc_ctrl_i),
      .rc_status_o       (rc_status_o),
      .irq_i             (irq_i),
      .mtime_i           (mtime_i),
      .dbg_req_i         (dbg_req_i),
      .dbg_rsp_o         (dbg_rsp_o),
      .dbg_trig_i        (dbg_trig_i),
      .retire_o          (retire_o),
      .err_o             (err_rf_o),
      .rf_inj_i          (rf_inj_i),
      .rf_inj_done_o     (rf_inj_done_o),
      .resv_clear_o      (resv_clear_o),
      .reg_req_valid_i   (reg_req_valid_i),
      .reg_req_ready_o   (reg_req_ready_o),
      .reg_req_i         (reg_req_i),
      .reg_rsp_valid_o   (reg_rsp_valid_o),
      .reg_rsp_o         (reg_rsp_o),
      .hpm_fe_i          (hpm_fe),
      .hpm_dc_i          (hpm_dc),
      .hpm_dc_sb_full_i  (hpm_dc_sb_full),
      .hpm_ext_i         (hpm_ext_i),
      .wdt_timeout_i     (wdt_timeout_i),
      .rcv_kill_o        (rcv_kill),
      .rcv_hold_o        (rcv_hold),
      .rcv_busy_o        (rcv_busy),
      .rcv_st_valid_i    (rcv_st_valid),
      .rcv_st_i          (rcv_st),
      .rcv_rel_valid_o   (rcv_rel_valid),
      .rcv_rel_o         (rcv_rel),
      .rcv_rel_ready_i   (rcv_rel_ready),
      .rcv_ld_i          (rcv_ld),
      .rcv_ld_overlap_o  (rcv_ld_overlap),
      .rcv_inj_i         (rcv_inj_i),
      .rcv_inj_done_o    (rcv_inj_done_o),
      .bist_req_i        (bist_req_i),
      .bist_rsp_o        (rcv_bist_rsp),
      .rtm_pop_hold_o    (rtm_pop_hold)
  );

  idscp_dc_top #(
      .Cfg(Cfg)
  ) u_dc (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .test_en_i           (test_en_i),
      .lsu_req_valid_i     (lsu_req_valid),
      .lsu_req_ready_o     (lsu_req_ready),
      .lsu_req_i           (lsu_req),
      .lsu_req_slot_i      (lsu_req_slot),
      .lsu_rsp_valid_o     (lsu_rsp_valid),
      .lsu_rsp_o           (lsu_rsp),
      .lsu_rsp_next_o      (lsu_rsp_next),
      .lsu_commit_valid_i  (lsu_commit_valid),
      .lsu_commit_i        (lsu_commit),
      .lsu_cpl_valid_o     (lsu_cpl_valid),
      .lsu_cpl_ready_i     (lsu_cpl_ready),
      .lsu_cpl_o           (lsu_cpl),
      .hart_flush_i        (lsu_flush),
      .idle_o              (lsu_idle),
      .epoch_i             (epoch),
      .restart_i           (restart | rcv_kill),
      .resv_clear_i        (resv_clear_o),
      .seg_attr_i          (seg_attr_i),
      .fw_window_i         (fw_window_i),
      .dc_enable_i         (dc_enable_i),
      .prefetch_enable_i   (prefetch_enable_i),
      .dc_invalidate_i     (dc_invalidate_i),
      .dc_clean_all_i      (dc_clean_all_i),
      .dc_flush_all_i      (dc_flush_all_i),
      .dc_maint_busy_o     (dc_maint_busy_o),
      .scrub_enable_i      (dc_scrub_enable_i),
      .scrub_interval_i    (dc_scrub_period_i),
      .ic_invalidate_o     (fence_i_invalidate),
      .ic_invalidate_busy_i(ic_invalidate_busy),
      .tcm_req_valid_o     (tcmd_req_valid_o),
      .tcm_req_ready_i     (tcmd_req_ready_i),
      .tcm_req_o           (tcmd_req_o),
      .tcm_rsp_valid_i     (tcmd_rsp_valid_i),
      .tcm_rsp_i           (tcmd_rsp_i),
      .fill_req_valid_o    (fill_req_valid_o),
      .fill_req_ready_i    (fill_req_ready_i),
      .fill_req_o          (fill_req_o),
      .fill_rsp_valid_i    (fill_rsp_valid_i),
      .fill_rsp_i          (fill_rsp_i),
      .sb_req_valid_o      (sb_req_valid_o),
      .sb_req_ready_i      (sb_req_ready_i),
      .sb_req_o            (sb_req_o),
      .sb_rsp_valid_i      (sb_rsp_valid_i),
      .sb_rsp_i            (sb_rsp_i),
      .unc_req_valid_o     (unc_req_valid_o),
      .unc_req_ready_i     (unc_req_ready_i),
      .unc_req_o           (unc_req_o),
      .unc_rsp_valid_i     (unc_rsp_valid_i),
      .unc_rsp_i           (unc_rsp_i),
      .rb_req_valid_o      (rb_req_valid_o),
      .rb_req_ready_i      (rb_req_ready_i),
      .rb_req_o            (rb_req_o),
      .rb_rsp_valid_i      (rb_rsp_valid_i),
      .rb_rsp_i            (rb_rsp_i),
      .fp_req_valid_o      (fp_req_valid_o),
      .fp_req_ready_i      (fp_req_ready_i),
      .fp_req_o            (fp_req_o),
      .fp_rsp_valid_i      (fp_rsp_valid_i),
      .fp_rsp_i            (fp_rsp_i),
      .ctq_peek_i          (ctq_peek_i),
      .ctq_pop_valid_o     (ctq_pop_valid_o),
      .ctq_pop_hart_o      (ctq_pop_hart_o),
      .inj_data_i          (dc_data_inj_i),
      .inj_tag_i           (dc_tag_inj_i),
      .inj_data_done_o     (dc_data_inj_done_o),
      .inj_tag_done_o      (dc_tag_inj_done_o),
      .bus_err_irq_o       (bus_err_o),
      .fw_err_o            (err_fw_o),
      .rcv_hold_i          (rcv_hold),
      .rcv_busy_i          (rcv_busy),
      .rcv_st_valid_o      (rcv_st_valid),
      .rcv_st_o            (rcv_st),
      .rcv_rel_valid_i     (rcv_rel_valid),
      .rcv_rel_i           (rcv_rel),
      .rcv_rel_ready_o     (rcv_rel_ready),
      .rcv_ld_o            (rcv_ld),
      .rcv_ld_overlap_i    (rcv_ld_overlap),
      .rtm_pop_hold_i      (rtm_pop_hold),
      .err_o               (err_dc_o),
      .err_upd_o           (err_dc_upd_o),
      .hpm_o               (hpm_dc),
      .hpm_sb_full_o       (hpm_dc_sb_full),
      .bist_req_i          (bist_req_i),
      .bist_rsp_o          (dc_bist_rsp)
  );

  // Self-test responses at their array indices.
  always_comb begin
    bist_rsp_o = '0;
    for (int unsigned w = 0; w < 2; w++) begin
      bist_rsp_o[int'(idscp_mbist_pkg::MB_IC_TAG0)+w]  = ic_bist_rsp[w];
      bist_rsp_o[int'(idscp_mbist_pkg::MB_IC_DATA0)+w] = ic_bist_rsp[2+w];
    end
    for (int unsigned k = 0; k < 4; k++) begin
      bist_rsp_o[int'(idscp_mbist_pkg::MB_DC_TAG_B0W0)+k]  = dc_bist_rsp[k];
      bist_rsp_o[int'(idscp_mbist_pkg::MB_DC_DATA_B0W0)+k] = dc_bist_rsp[4+k];
    end
    for (int unsigned h = 1; h <= NumHarts; h++) begin
      bist_rsp_o[idscp_mbist_pkg::rcv_array(h, 1'b0)] = rcv_bist_rsp[2*(h-1)];
      bist_rsp_o[idscp_mbist_pkg::rcv_array(h, 1'b1)] = rcv_bist_rsp[2*(h-1)+1];
    end
  end

  `IDSCP_ASSERT_ONEHOT0(a_insn_pop_onehot, insn_pop, clk_i, rst_ni)
  `IDSCP_ASSERT(a_pop_valid, (insn_pop & ~insn_valid) == '0, clk_i, rst_ni)

endmodule
