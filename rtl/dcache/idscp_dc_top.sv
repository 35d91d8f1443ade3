// idscp_dc_top: load-store unit and data cache of the compute core.
// Function: X accepts one request per cycle and reads the banked cache arrays (and loads a TCM
// load into the TCM port's output register); M decodes the address, compares tags (and checks the
// next line in the other bank), looks up the fill buffers and the store buffer; W (idscp_dc_wstage)
// corrects SECDED, aligns the load and answers lsu_rsp, then acts on lsu_commit. Cycles without an
// accepted request serve replays of parked loads, then store update lookups; fill and store update
// writes go through the arrays' write stage (write ports independent of the lookups). Parked
// requests complete through lsu_cpl; an epoch change or a restart pulse cancels a hart's slot.
// With Cfg.axi_exclusive, LR, SC and AMOs to exclusive-capable segments run as AXI exclusive
// accesses of the uncached port from the parked slots, which invalidate the line through the
// store update pipeline and the fill path's stale marking; resv_clear_i (a trap) clears the
// hart's reservation.
// With Cfg.wb_dcache, stores of write-back segments update the cache only (a miss writes its bytes
// through the eviction buffer and allocates the line); dirty victims, cache-block operations,
// clean-all and flush-all write lines back through the eviction buffer (idscp_dc_evb), whose
// 4-beat bursts share the fill port; line operations run in the store update pipeline
// (requesters in idscp_dc_lop_arb, walk in idscp_dc_maint).
// A context-queue pop reads its hart's peek in M and answers in W like a cache hit.
// Response slot: a TCM load sent with lsu_req_slot_i (nothing behind it in the pipeline) and
// accepted by the TCM in M answers lsu_rsp_next_o in W and its data in a second lsu_rsp one cycle
// later (the TCM answers two cycles after accepting), instead of parking.
// Structure: the pipeline stages, MSHRs, TCM port arbiter and error reporting in idscp_dc_lsu;
// the cache arrays, store buffer, store update and parked slots beside it.
// Latency: lsu_rsp exactly two cycles after acceptance (three for a slot TCM load);
// lsu_req_ready_o depends on flops only.
// Handshakes: every *_req port holds valid and payload until accepted, all driven from flops;
// responses are never back-pressured; lsu_cpl is valid/ready from flops.
// Performance-monitor taps (Cfg.zihpm), registered: hpm_o per hart (committed cacheable load,
// its miss, parked load waiting for an MSHR) and hpm_sb_full_o (requests refused for lack of
// store-buffer room), each in the cycle after its event; 0 without zihpm.
`include "idscp_assert.svh"

module idscp_dc_top #(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain,
    localparam int unsigned N = Cfg.num_cmp_harts
) (
    // Clock and reset; scan-test enable of the clock gates (Cfg.clock_gating)
    input  logic                                                    clk_i,
    input  logic                                                    rst_ni,
    input  logic                                                    test_en_i = 1'b0,
    // Pipeline: request (X), response (W), commit (W), parked completions
    input  logic                                                    lsu_req_valid_i,
    output logic                                                    lsu_req_ready_o,
    input  idscp_cmp_pkg::lsu_req_t                                 lsu_req_i,
    input  logic                                                    lsu_req_slot_i,
    output logic                                                    lsu_rsp_valid_o,
    output idscp_cmp_pkg::lsu_rsp_t                                 lsu_rsp_o,
    output logic                                                    lsu_rsp_next_o,
    input  logic                                                    lsu_commit_valid_i,
    input  idscp_cmp_pkg::lsu_commit_t                              lsu_commit_i,
    output logic                                                    lsu_cpl_valid_o,
    input  logic                                                    lsu_cpl_ready_i,
    output idscp_cmp_pkg::lsu_cpl_t                                 lsu_cpl_o,
    input  logic                       [                     N-1:0] hart_flush_i,
    output logic                       [                     N-1:0] idle_o,
    input  idscp_pkg::epoch_t          [                     N-1:0] epoch_i,
    input  logic                       [                     N-1:0] restart_i,
    input  logic                       [                     N-1:0] resv_clear_i,
    // Configuration
    input  idscp_pkg::seg_attr_t       [idscp_pkg::NumSegments-1:0] seg_attr_i,
    input  idscp_pkg::fw_window_t                                   fw_window_i,
    input  logic                                                    dc_enable_i,
    input  logic                                                    prefetch_enable_i,
    input  logic                                                    dc_invalidate_i,
    // Write-back D-cache (Cfg.wb_dcache): clean-all and flush-all commands, busy, scrubber
    input  logic                                                    dc_clean_all_i,
    input  logic                                                    dc_flush_all_i,
    output logic                                                    dc_maint_busy_o,
    input  logic                                                    scrub_enable_i,
    input  logic                       [                      15:0] scrub_interval_i,
    // I-cache invalidation (FENCE.I)
    output logic                                                    ic_invalidate_o,
    input  logic                                                    ic_invalidate_busy_i,
    // TCM data port
    output logic                                                    tcm_req_valid_o,
    input  logic                                                    tcm_req_ready_i,
    output idscp_pkg::tcm_req_t                                     tcm_req_o,
    input  logic                                                    tcm_rsp_valid_i,
    input  idscp_pkg::tcm_rsp_t                                     tcm_rsp_i,
    // Memory port: line fills and prefetches
    output logic                                                    fill_req_valid_o,
    input  logic                                                    fill_req_ready_i,
    output idscp_pkg::mem_req_t                                     fill_req_o,
    input  logic                                                    fill_rsp_valid_i,
    input  idscp_pkg::mem_rsp_t                                     fill_rsp_i,
    // Memory port: store buffer
    output logic                                                    sb_req_valid_o,
    input  logic                                                    sb_req_ready_i,
    output idscp_pkg::mem_req_t                                     sb_req_o,
    input  logic                                                    sb_rsp_valid_i,
    input  idscp_pkg::mem_rsp_t                                     sb_rsp_i,
    // Memory port: uncached loads
    output logic                                                    unc_req_valid_o,
    input  logic                                                    unc_req_ready_i,
    output idscp_pkg::mem_req_t                                     unc_req_o,
    input  logic                                                    unc_rsp_valid_i,
    input  idscp_pkg::mem_rsp_t                                     unc_rsp_i,
    // Register bus master (shared register segment)
    output logic                                                    rb_req_valid_o,
    input  logic                                                    rb_req_ready_i,
    output idscp_pkg::rb_req_t                                      rb_req_o,
    input  logic                                                    rb_rsp_valid_i,
    input  idscp_pkg::rb_rsp_t                                      rb_rsp_i,
    // Hart fast page bus
    output logic                                                    fp_req_valid_o,
    input  logic                                                    fp_req_ready_i,
    output idscp_pkg::rb_req_t                                      fp_req_o,
    input  logic                                                    fp_rsp_valid_i,
    input  idscp_pkg::fp_rsp_t                                      fp_rsp_i,
    // Context queue: per-hart peek (read in M) and the pop of a committed pop in W
    input  idscp_pkg::ctq_peek_t       [                     N-1:0] ctq_peek_i,
    output logic                                                    ctq_pop_valid_o,
    output idscp_pkg::hart_id_t                                     ctq_pop_hart_o,
    // Error injection: data array (next written word), tag array (next fill)
    input  idscp_pkg::inj_ctrl_t                                    inj_data_i,
    input  idscp_pkg::inj_ctrl_t                                    inj_tag_i,
    output logic                                                    inj_data_done_o,
    output logic                                                    inj_tag_done_o,
    // Errors
    output logic                       [                     N-1:0] bus_err_irq_o,
    output idscp_pkg::err_event_t                                   err_o,
    output idscp_pkg::err_event_t                                   err_upd_o,
    output idscp_pkg::err_event_t                                   fw_err_o,
    // Performance-monitor event taps
    output idscp_cmp_pkg::dc_hpm_t     [                     N-1:0] hpm_o,
    output logic                                                    hpm_sb_full_o,
    // Recovery unit: held stores of the store buffer (Cfg.recovery; 0 when not connected)
    input  logic                       [                     N-1:0] rcv_hold_i = '0,
    input  logic                       [                     N-1:0] rcv_busy_i = '0,
    output logic                                                    rcv_st_valid_o,
    output idscp_cmp_pkg::rcv_st_t                                  rcv_st_o,
    input  logic                                                    rcv_rel_valid_i = 1'b0,
    input  idscp_cmp_pkg::rcv_st_t                                  rcv_rel_i = '0,
    output logic                                                    rcv_rel_ready_o,
    output idscp_cmp_pkg::rcv_ld_t                                  rcv_ld_o,
    input  logic                                                    rcv_ld_overlap_i = 1'b0,
    // Memory self-test (Cfg.mbist; the input defaults to idle): broadcast request; responses
    // of the tag RAMs (2 * bank + way) and the data RAMs (4 + 2 * bank + way)
    input  idscp_pkg::mbist_req_t                                   bist_req_i = '0,
    output idscp_pkg::mbist_rsp_t      [                       7:0] bist_rsp_o,
    // Redundant-thread mode (Cfg.rtm): a leading hart's context-queue pops park (0 when not
    // connected)
    input  logic                       [                     N-1:0] rtm_pop_hold_i = '0
);

  import idscp_pkg::*;
  import idscp_dc_pkg::*;
  import idscp_cmp_pkg::*;
  import idscp_riscv_pkg::*;

  `IDSCP_STATIC_ASSERT(g_cfg_check, idscp_cfg_pkg::cfg_check(Cfg), "idscp_dc_top: bad Cfg")
  `IDSCP_STATIC_ASSERT(g_sb_check, Cfg.sb_entries <= 8, "idscp_dc_top: TCM tags hold 8 entries")

  localparam int unsigned HIdxW = (N > 1) ? $clog2(N) : 1;
  localparam int unsigned MshrIdxW = (Cfg.mshrs > 1) ? $clog2(Cfg.mshrs) : 1;
  localparam int unsigned SbCntW = $clog2(Cfg.sb_entries + 1);
  localparam int unsigned SbIdxW = $clog2(Cfg.sb_entries);

  // ---------------------------------------------------------------------------------------------
  // Sub-unit wires
  // ---------------------------------------------------------------------------------------------
  // Store buffer
  logic        [                  SbCntW-1:0] sb_free_cnt;
  logic        [                       N-1:0] sb_hart_busy;
  logic        [                       N-1:0] sb_entry_busy;
  logic                                       sb_ld_overlap;
  logic                                       sb_ld_fwd;
  dword_t                                     sb_ld_fwd_data;
  logic                                       sb_tcm_valid;
  tcm_req_t                                   sb_tcm_req;
  logic                                       sb_tcm_gnt;
  logic                                       sb_ack_any;
  logic                                       sb_stale_valid;
  line_addr_t                                 sb_stale_line;
  logic                                       stale_valid;
  line_addr_t                                 stale_line;
  logic                                       sb_wr_err;
  hart_id_t                                   sb_wr_err_hart;
  epoch_t                                     sb_wr_err_epoch;
  logic                                       sb_up_valid;
  logic        [                  SbIdxW-1:0] sb_up_idx;
  dword_addr_t                                sb_up_dword;
  logic        [                         7:0] sb_up_be;
  dword_t                                     sb_up_data;
  hart_id_t                                   sb_up_hart;
  // Store update
  logic                                       up_take;
  logic                                       up_done;
  logic        [                  SbIdxW-1:0] up_done_idx;
  logic                                       up_lk_valid;
  addr_t                                      up_lk_addr;
  logic                                       up_lk_gnt;
  logic                                       up_wr_valid;
  line_addr_t                                 up_wr_line;
  logic                                       up_wr_way;
  logic        [               LineCodeW-1:0] up_wr_data;
  logic                                       up_wr_gnt;
  logic                                       up_inv;
  logic                                       up_inv_err;
  logic        [                         6:0] up_inv_syn;
  hart_id_t                                   up_lk_hart;
  logic        [                         2:0] up_wr_word;
  logic                                       up_corr;
  addr_t                                      up_corr_addr;
  logic        [                         6:0] up_corr_syn;
  hart_id_t                                   up_g_hart;
  logic                                       up_fill_block;
  logic                                       arr_up_inj;
  logic        [                   CodeW-1:0] arr_up_inj_mask;
  // MSHRs: fill beats and line writes
  logic                                       ms_free;
  logic                                       beat_valid;
  logic        [                MshrIdxW-1:0] beat_mshr;
  dword_sel_t                                 beat_dword;
  dword_t                                     beat_data;
  logic                                       beat_bad;
  logic                                       beat_abort;
  logic                                       fw_req;
  logic                                       fw_offer;
  line_addr_t                                 fw_line;
  logic        [               LineCodeW-1:0] fw_data;
  logic                                       fw_gnt;
  // Array
  logic                                       arr_rd;
  logic                                       x_accept;
  logic                                       x_pipe_far;
  addr_t                                      x_int_addr;
  logic                                       x_int_far;
  logic                                       arr_wq_fill;
  line_addr_t                                 arr_wq_line;
  logic                                       arr_hit;
  logic                                       arr_way;
  logic        [                   CodeW-1:0] arr_word;
  logic        [               LineCodeW-1:0] arr_row;
  logic                                       arr_tag_err;
  logic                                       arr_next_valid;
  logic                                       arr_next_present;
  line_addr_t                                 arr_next_line;
  logic                                       arr_far;
  logic                                       inv_way_valid;
  // Parked slots
  logic        [                       N-1:0] slot_idle;
  logic        [                       N-1:0] slot_outst;
  logic                                       slot_mshr_waiting;
  logic                                       rp_valid;
  lsu_req_t                                   rp_req;
  logic                                       rp_gnt;
  logic                                       pk_tcm_valid;
  tcm_req_t                                   pk_tcm_req;
  logic                                       pk_tcm_gnt;
  logic                                       pk_wr_valid;
  slot_state_e                                pk_wr_state;
  slot_port_e                                 pk_wr_port;
  logic        [                MshrIdxW-1:0] pk_wr_mshr;
  word_t                                      pk_wr_rdata;
  logic                                       pk_wr_fault;
  exc_cause_e                                 pk_wr_cause;
  // Exclusive accesses: line invalidation and events
  logic                                       xi_mark_valid;
  line_addr_t                                 xi_mark_line;
  logic                                       xi_valid;
  line_addr_t                                 xi_line;
  hart_id_t                                   xi_hart;
  logic                                       xi_take;
  logic                                       xi_done;
  logic                                       xev_valid;
  logic        [                         2:0] xev_cause;
  hart_id_t                                   xev_hart;
  addr_t                                      xev_addr;
  // M and W registers, committed stores
  lsu_req_t                                   m_req;
  xop_kind_e                                  w_kind;
  lsu_req_t                                   w_req;
  logic        [                   HIdxW-1:0] w_hidx;
  // Performance-monitor taps
  logic                                       hpm_access;
  logic                                       hpm_miss;
  logic                                       hpm_sb_full;
  logic        [                       N-1:0] hpm_mshr_wait;
  line_addr_t                                 w_line;
  logic                                       w_way;
  logic                                       st_valid;
  logic                                       st_to_tcm;
  logic                                       st_device;
  logic                                       st_cacheable;
  // TCM port responses
  logic                                       tcm_rsp_sb;
  logic                                       tcm_rsp_pk;
  logic                                       tcm_xrsp_valid;
  logic        [                   HIdxW-1:0] tcm_xrsp_idx;
  // MSHR fill port (merged with the write-backs by the eviction buffer)
  logic                                       ms_fill_req_valid;
  logic                                       ms_fill_req_ready;
  mem_req_t                                   ms_fill_req;
  logic                                       ms_fill_rsp_valid;
  mem_rsp_t                                   ms_fill_rsp;
  // Write-back: store update, arrays, eviction buffer, line operations, events
  logic                                       st_wb;
  logic                                       sb_up_wb;
  logic                                       up_retry;
  logic                                       xi_retry;
  logic                                       m_inflight;
  logic                                       up_lk_by_way;
  logic                                       up_lk_way;
  logic                                       up_wr_twr;
  logic                                       up_wr_tdirty;
  logic                                       up_linv;
  logic                                       arr_m_dirty;
  logic        [                   CodeW-1:0] arr_m_tag_code;
  logic                                       arr_terr_dirty;
  logic                                       arr_m_cleared;
  logic                                       arr_vic_req;
  line_addr_t                                 arr_vic_line;
  logic                                       arr_vic_way;
  logic                                       arr_ev_req;
  line_addr_t                                 arr_ev_line;
  logic                                       arr_ev_way;
  logic                                       arr_ev_take;
  line_addr_t                                 vd_line;
  logic        [             Cfg.dc_ways-1:0] vd_valid;
  logic        [             Cfg.dc_ways-1:0] vd_dirty;
  logic                                       evb_free;
  logic                                       evb_empty;
  logic                                       evb_freed;
  logic        [              EvbEntries-1:0] evb_valid;
  line_addr_t  [              EvbEntries-1:0] evb_line;
  logic                                       evb_push;
  line_addr_t                                 evb_push_line;
  logic        [               LineCodeW-1:0] evb_push_row;
  logic        [idscp_cfg_pkg::LineBytes-1:0] evb_push_strb;
  logic                                       evb_push_store;
  hart_id_t                                   evb_push_hart;
  logic                                       up_push_may;
  line_addr_t                                 up_push_line;
  logic                                       up_push_set;
  logic        [                       N-1:0] evb_st_harts;
  logic        [                       N-1:0] xl_valid;
  line_addr_t  [                       N-1:0] xl_line;
  logic                                       up_mark_valid;
  line_addr_t                                 up_mark_line;
  logic                                       tev_valid;
  line_addr_t                                 tev_line;
  logic        [                         6:0] tev_syn;
  logic                                       cev_valid;
  line_addr_t                                 cev_line;
  logic        [                         6:0] cev_syn;
  logic                                       lop_valid;
  lop_kind_e                                  lop_kind;
  line_addr_t                                 lop_line;
  logic                                       lop_way;
  logic                                       lop_take;
  logic                                       lop_done;
  logic                                       lop_retry;
  logic                                       cb_lop_valid;
  lop_kind_e                                  cb_lop_kind;
  line_addr_t                                 cb_lop_line;
  logic                                       cb_lop_take;
  logic                                       cb_lop_done;
  logic                                       wb_wake;
  logic                                       wb_unc;
  logic                                       wb_corr;
  addr_t                                      wb_addr;
  addr_t                                      wb_corr_addr;
  logic        [                         6:0] wb_corr_syn;
  logic        [                         6:0] wb_syn;

  // The fill path's stale marking: a cacheable store acknowledge, or, in a cycle without one, the
  // line invalidation of an exclusive access.
  if (Cfg.axi_exclusive) begin : g_stale_excl
    assign stale_valid = sb_stale_valid || xi_mark_valid;
    assign stale_line  = sb_stale_valid ? sb_stale_line : xi_mark_line;
  end else begin : g_stale
    assign stale_valid = sb_stale_valid;
    assign stale_line  = sb_stale_line;
    // Without AXI exclusives the parked slots mark nothing (their outputs are constant).
    logic unused_mark;
    assign unused_mark = ^{xi_mark_valid, xi_mark_line};
  end

  // ---------------------------------------------------------------------------------------------
  // Load-store pipeline: X, M, W, MSHRs, TCM port arbiter, errors and idle
  // ---------------------------------------------------------------------------------------------
  idscp_dc_lsu #(
      .Cfg(Cfg)
  ) u_lsu (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .test_en_i          (test_en_i),
      .lsu_req_valid_i    (lsu_req_valid_i),
      .lsu_req_ready_o    (lsu_req_ready_o),
      .lsu_req_i          (lsu_req_i),
      .lsu_req_slot_i     (lsu_req_slot_i),
      .lsu_rsp_valid_o    (lsu_rsp_valid_o),
      .lsu_rsp_o          (lsu_rsp_o),
      .lsu_rsp_next_o     (lsu_rsp_next_o),
      .lsu_commit_valid_i (lsu_commit_valid_i),
      .lsu_commit_i       (lsu_commit_i),
      .rtm_pop_hold_i     (rtm_pop_hold_i),
      .hart_flush_i       (hart_flush_i),
      .idle_o             (idle_o),
      .epoch_i            (epoch_i),
      .seg_attr_i         (seg_attr_i),
      .fw_window_i        (fw_window_i),
      .dc_enable_i        (dc_enable_i),
      .prefetch_enable_i  (prefetch_enable_i),
      .dc_invalidate_i    (dc_invalidate_i),
      .tcm_req_valid_o    (tcm_req_valid_o),
      .tcm_req_ready_i    (tcm_req_ready_i),
      .tcm_req_o          (tcm_req_o),
      .tcm_rsp_valid_i    (tcm_rsp_valid_i),
      .tcm_rsp_i          (tcm_rsp_i),
      .fill_req_valid_o   (ms_fill_req_valid),
      .fill_req_ready_i   (ms_fill_req_ready),
      .fill_req_o         (ms_fill_req),
      .fill_rsp_valid_i   (ms_fill_rsp_valid),
      .fill_rsp_i         (ms_fill_rsp),
      .ctq_peek_i         (ctq_peek_i),
      .ctq_pop_valid_o    (ctq_pop_valid_o),
      .ctq_pop_hart_o     (ctq_pop_hart_o),
      .bus_err_irq_o      (bus_err_irq_o),
      .err_o              (err_o),
      .err_upd_o          (err_upd_o),
      .fw_err_o           (fw_err_o),
      .m_req_o            (m_req),
      .w_kind_o           (w_kind),
      .w_req_o            (w_req),
      .w_hidx_o           (w_hidx),
      .hpm_access_o       (hpm_access),
      .hpm_miss_o         (hpm_miss),
      .hpm_sb_full_o      (hpm_sb_full),
      .sb_free_cnt_i      (sb_free_cnt),
      .sb_hart_busy_i     (sb_hart_busy),
      .sb_ld_overlap_i    (sb_ld_overlap),
      .sb_ld_fwd_i        (sb_ld_fwd),
      .sb_ld_fwd_data_i   (sb_ld_fwd_data),
      .sb_tcm_valid_i     (sb_tcm_valid),
      .sb_tcm_req_i       (sb_tcm_req),
      .sb_tcm_gnt_o       (sb_tcm_gnt),
      .sb_tcm_rsp_o       (tcm_rsp_sb),
      .sb_ack_i           (sb_ack_any),
      .sb_stale_valid_i   (stale_valid),
      .sb_stale_line_i    (stale_line),
      .sb_wr_err_i        (sb_wr_err),
      .sb_wr_err_hart_i   (sb_wr_err_hart),
      .sb_wr_err_epoch_i  (sb_wr_err_epoch),
      .sb_up_hart_i       (up_lk_hart),
      .st_valid_o         (st_valid),
      .st_to_tcm_o        (st_to_tcm),
      .st_device_o        (st_device),
      .st_cacheable_o     (st_cacheable),
      .up_lk_valid_i      (up_lk_valid),
      .up_lk_addr_i       (up_lk_addr),
      .up_lk_gnt_o        (up_lk_gnt),
      .up_fill_block_i    (up_fill_block),
      .up_inv_i           (up_inv_err),
      .up_inv_syn_i       (up_inv_syn),
      .up_line_i          (up_wr_line),
      .up_hart_i          (up_g_hart),
      .up_corr_i          (up_corr),
      .up_corr_addr_i     (up_corr_addr),
      .up_corr_syn_i      (up_corr_syn),
      .xev_valid_i        (xev_valid),
      .xev_cause_i        (xev_cause),
      .xev_hart_i         (xev_hart),
      .xev_addr_i         (xev_addr),
      .arr_rd_o           (arr_rd),
      .x_accept_o         (x_accept),
      .x_pipe_far_o       (x_pipe_far),
      .x_int_addr_o       (x_int_addr),
      .x_int_far_o        (x_int_far),
      .fw_req_o           (fw_req),
      .fw_offer_o         (fw_offer),
      .fw_line_o          (fw_line),
      .fw_data_o          (fw_data),
      .fw_gnt_i           (fw_gnt),
      .arr_wq_fill_i      (arr_wq_fill),
      .arr_wq_line_i      (arr_wq_line),
      .arr_hit_i          (arr_hit),
      .arr_way_i          (arr_way),
      .arr_word_i         (arr_word),
      .arr_tag_err_i      (arr_tag_err),
      .arr_next_valid_i   (arr_next_valid),
      .arr_next_present_i (arr_next_present),
      .arr_next_line_i    (arr_next_line),
      .arr_far_i          (arr_far),
      .inv_way_valid_o    (inv_way_valid),
      .w_line_o           (w_line),
      .w_way_o            (w_way),
      .slot_idle_i        (slot_idle),
      .slot_outst_i       (slot_outst),
      .slot_mshr_waiting_i(slot_mshr_waiting),
      .ms_free_o          (ms_free),
      .rp_valid_i         (rp_valid),
      .rp_req_i           (rp_req),
      .rp_gnt_o           (rp_gnt),
      .pk_wr_valid_o      (pk_wr_valid),
      .pk_wr_state_o      (pk_wr_state),
      .pk_wr_port_o       (pk_wr_port),
      .pk_wr_mshr_o       (pk_wr_mshr),
      .pk_wr_rdata_o      (pk_wr_rdata),
      .pk_wr_fault_o      (pk_wr_fault),
      .pk_wr_cause_o      (pk_wr_cause),
      .beat_valid_o       (beat_valid),
      .beat_mshr_o        (beat_mshr),
      .beat_dword_o       (beat_dword),
      .beat_data_o        (beat_data),
      .beat_bad_o         (beat_bad),
      .beat_abort_o       (beat_abort),
      .pk_tcm_valid_i     (pk_tcm_valid),
      .pk_tcm_req_i       (pk_tcm_req),
      .pk_tcm_gnt_o       (pk_tcm_gnt),
      .pk_tcm_rsp_o       (tcm_rsp_pk),
      .tcm_xrsp_valid_o   (tcm_xrsp_valid),
      .tcm_xrsp_idx_o     (tcm_xrsp_idx),
      .cpl_valid_i        (lsu_cpl_valid_o),
      .cpl_hart_i         (lsu_cpl_o.hart),
      .evb_valid_i        (evb_valid),
      .evb_line_i         (evb_line),
      .ev_req_i           (arr_ev_req),
      .ev_line_i          (arr_ev_line),
      .wb_wake_i          (wb_wake),
      .up_push_may_i      (up_push_may),
      .up_push_line_i     (up_push_line),
      .up_push_set_i      (up_push_set),
      .arr_terr_dirty_i   (arr_terr_dirty),
      .wb_stale_valid_i   (up_mark_valid),
      .wb_stale_line_i    (up_mark_line),
      .st_wb_o            (st_wb),
      .m_inflight_o       (m_inflight),
      .evb_busy_i         (!evb_empty),
      .xl_valid_i         (xl_valid),
      .xl_line_i          (xl_line),
      .wb_unc_i           (wb_unc),
      .wb_corr_i          (wb_corr),
      .wb_addr_i          (wb_addr),
      .wb_syndrome_i      (wb_syn),
      .wb_corr_addr_i     (wb_corr_addr),
      .wb_corr_syndrome_i (wb_corr_syn)
  );

  // ---------------------------------------------------------------------------------------------
  // Cache arrays, store buffer, store update, parked slots
  // ---------------------------------------------------------------------------------------------
  idscp_dc_array #(
      .Cfg(Cfg)
  ) u_array (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .rd_valid_i      (arr_rd),
      .rd_pipe_i       (x_accept),
      .rd_pipe_addr_i  (lsu_req_i.addr),
      .rd_pipe_far_i   (x_pipe_far),
      .rd_int_addr_i   (x_int_addr),
      .rd_int_far_i    (x_int_far),
      .wr_offer_i      (fw_offer),
      .wr_valid_i      (fw_req),
      .wr_line_i       (fw_line),
      .wr_data_i       (fw_data),
      .wr_gnt_o        (fw_gnt),
      .up_valid_i      (up_wr_valid),
      .up_line_i       (up_wr_line),
      .up_way_i        (up_wr_way),
      .up_data_i       (up_wr_data),
      .up_gnt_o        (up_wr_gnt),
      .up_inv_i        (up_inv),
      .up_word_i       (up_wr_word),
      .up_inj_o        (arr_up_inj),
      .up_inj_mask_o   (arr_up_inj_mask),
      .up_twr_i        (up_wr_twr),
      .up_tdirty_i     (up_wr_tdirty),
      .up_linv_i       (up_linv),
      .rd_by_way_i     (up_lk_by_way),
      .rd_way_i        (up_lk_way),
      .vic_req_o       (arr_vic_req),
      .vic_line_o      (arr_vic_line),
      .vic_way_o       (arr_vic_way),
      .ev_req_o        (arr_ev_req),
      .ev_line_o       (arr_ev_line),
      .ev_way_o        (arr_ev_way),
      .ev_take_i       (arr_ev_take),
      .m_dirty_o       (arr_m_dirty),
      .m_tag_code_o    (arr_m_tag_code),
      .m_terr_dirty_o  (arr_terr_dirty),
      .vd_line_i       (vd_line),
      .vd_valid_o      (vd_valid),
      .vd_dirty_o      (vd_dirty),
      .inj_data_i      (inj_data_i),
      .inj_tag_i       (inj_tag_i),
      .inj_data_done_o (inj_data_done_o),
      .inj_tag_done_o  (inj_tag_done_o),
      .wq_fill_o       (arr_wq_fill),
      .wq_line_o       (arr_wq_line),
      .m_hit_o         (arr_hit),
      .m_way_o         (arr_way),
      .m_word_o        (arr_word),
      .m_row_o         (arr_row),
      .m_tag_err_o     (arr_tag_err),
      .m_cleared_o     (arr_m_cleared),
      .m_next_valid_o  (arr_next_valid),
      .m_next_present_o(arr_next_present),
      .m_next_line_o   (arr_next_line),
      .m_far_o         (arr_far),
      .inv_all_i       (dc_invalidate_i),
      .inv_way_valid_i (inv_way_valid),
      .inv_way_line_i  (w_line),
      .inv_way_i       (w_way),
      .bist_req_i      (bist_req_i),
      .bist_rsp_o      (bist_rsp_o)
  );

  idscp_dc_sb #(
      .Cfg(Cfg)
  ) u_sb (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .st_valid_i     (st_valid),
      .st_hart_i      (w_req.hart),
      .st_epoch_i     (epoch_i[w_hidx]),
      .st_addr_i      (w_req.addr),
      .st_size_i      (w_req.size),
      .st_wdata_i     (w_req.wdata),
      .st_to_tcm_i    (st_to_tcm),
      .st_device_i    (st_device),
      .st_cacheable_i (st_cacheable),
      .st_wb_i        (st_wb),
      .ld_hart_i      (m_req.hart),
      .ld_addr_i      (m_req.addr),
      .ld_size_i      (m_req.size),
      .ld_overlap_o   (sb_ld_overlap),
      .ld_fwd_o       (sb_ld_fwd),
      .ld_fwd_data_o  (sb_ld_fwd_data),
      .free_cnt_o     (sb_free_cnt),
      .hart_busy_o    (sb_hart_busy),
      .entry_busy_o   (sb_entry_busy),
      .sb_req_valid_o (sb_req_valid_o),
      .sb_req_ready_i (sb_req_ready_i),
      .sb_req_o       (sb_req_o),
      .sb_rsp_valid_i (sb_rsp_valid_i),
      .sb_rsp_i       (sb_rsp_i),
      .tcm_valid_o    (sb_tcm_valid),
      .tcm_req_o      (sb_tcm_req),
      .tcm_gnt_i      (sb_tcm_gnt),
      .tcm_rsp_valid_i(tcm_rsp_sb),
      .tcm_rsp_i      (tcm_rsp_i),
      .ack_any_o      (sb_ack_any),
      .stale_valid_o  (sb_stale_valid),
      .stale_line_o   (sb_stale_line),
      .wr_err_o       (sb_wr_err),
      .wr_err_hart_o  (sb_wr_err_hart),
      .wr_err_epoch_o (sb_wr_err_epoch),
      .up_valid_o     (sb_up_valid),
      .up_idx_o       (sb_up_idx),
      .up_dword_o     (sb_up_dword),
      .up_be_o        (sb_up_be),
      .up_data_o      (sb_up_data),
      .up_hart_o      (sb_up_hart),
      .up_wb_o        (sb_up_wb),
      .up_take_i      (up_take),
      .up_done_i      (up_done),
      .up_retry_i     (up_retry),
      .up_done_idx_i  (up_done_idx),
      .rcv_hold_i     (rcv_hold_i),
      .rcv_busy_i     (rcv_busy_i),
      .rcv_st_valid_o (rcv_st_valid_o),
      .rcv_st_o       (rcv_st_o),
      .rcv_rel_valid_i(rcv_rel_valid_i),
      .rcv_rel_i      (rcv_rel_i),
      .rcv_rel_ready_o(rcv_rel_ready_o),
      .rcv_ld_o       (rcv_ld_o),
      .rcv_ld_hit_i   (rcv_ld_overlap_i)
  );

  idscp_dc_stupd #(
      .Cfg(Cfg)
  ) u_stupd (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .sb_valid_i     (sb_up_valid),
      .sb_idx_i       (sb_up_idx),
      .sb_dword_i     (sb_up_dword),
      .sb_be_i        (sb_up_be),
      .sb_data_i      (sb_up_data),
      .sb_hart_i      (sb_up_hart),
      .sb_wb_i        (sb_up_wb),
      .take_o         (up_take),
      .done_o         (up_done),
      .retry_o        (up_retry),
      .done_idx_o     (up_done_idx),
      .xi_valid_i     (xi_valid),
      .xi_line_i      (xi_line),
      .xi_hart_i      (xi_hart),
      .xi_take_o      (xi_take),
      .xi_done_o      (xi_done),
      .xi_retry_o     (xi_retry),
      .lop_valid_i    (lop_valid),
      .lop_kind_i     (lop_kind),
      .lop_line_i     (lop_line),
      .lop_way_i      (lop_way),
      .lop_take_o     (lop_take),
      .lop_done_o     (lop_done),
      .lop_retry_o    (lop_retry),
      .lk_valid_o     (up_lk_valid),
      .lk_addr_o      (up_lk_addr),
      .lk_hart_o      (up_lk_hart),
      .lk_gnt_i       (up_lk_gnt),
      .lk_by_way_o    (up_lk_by_way),
      .lk_way_o       (up_lk_way),
      .m_hit_i        (arr_hit),
      .m_way_i        (arr_way),
      .m_row_i        (arr_row),
      .m_dirty_i      (arr_m_dirty),
      .m_tag_code_i   (arr_m_tag_code),
      .m_terr_dirty_i (arr_terr_dirty),
      .m_inflight_i   (m_inflight),
      .m_cleared_i    (arr_m_cleared),
      .wq_fill_i      (arr_wq_fill),
      .wq_line_i      (arr_wq_line),
      .wr_valid_o     (up_wr_valid),
      .wr_line_o      (up_wr_line),
      .wr_way_o       (up_wr_way),
      .wr_data_o      (up_wr_data),
      .wr_gnt_i       (up_wr_gnt),
      .wr_word_o      (up_wr_word),
      .wr_inj_i       (arr_up_inj),
      .wr_inj_mask_i  (arr_up_inj_mask),
      .wr_twr_o       (up_wr_twr),
      .wr_tdirty_o    (up_wr_tdirty),
      .linv_o         (up_linv),
      .inv_valid_o    (up_inv),
      .inv_err_o      (up_inv_err),
      .inv_syndrome_o (up_inv_syn),
      .g_hart_o       (up_g_hart),
      .corr_valid_o   (up_corr),
      .corr_addr_o    (up_corr_addr),
      .corr_syndrome_o(up_corr_syn),
      .fill_line_i    (fw_line),
      .fill_block_o   (up_fill_block),
      .evb_free_i     (evb_free),
      .evb_push_o     (evb_push),
      .evb_line_o     (evb_push_line),
      .evb_row_o      (evb_push_row),
      .evb_strb_o     (evb_push_strb),
      .evb_store_o    (evb_push_store),
      .evb_hart_o     (evb_push_hart),
      .push_may_o     (up_push_may),
      .push_line_o    (up_push_line),
      .push_set_o     (up_push_set),
      .mark_valid_o   (up_mark_valid),
      .mark_line_o    (up_mark_line),
      .tev_valid_o    (tev_valid),
      .tev_line_o     (tev_line),
      .tev_syndrome_o (tev_syn),
      .cev_valid_o    (cev_valid),
      .cev_line_o     (cev_line),
      .cev_syndrome_o (cev_syn)
  );

  idscp_dc_park #(
      .Cfg(Cfg)
  ) u_park (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .wr_valid_i          (pk_wr_valid),
      .wr_replay_i         (w_kind == XOP_REPLAY),
      .wr_idx_i            (w_hidx),
      .wr_state_i          (pk_wr_state),
      .wr_port_i           (pk_wr_port),
      .wr_req_i            (w_req),
      .wr_mshr_i           (pk_wr_mshr),
      .wr_rdata_i          (pk_wr_rdata),
      .wr_fault_i          (pk_wr_fault),
      .wr_cause_i          (pk_wr_cause),
      .epoch_i             (epoch_i),
      .restart_i           (restart_i),
      .resv_clear_i        (resv_clear_i),
      .slot_idle_o         (slot_idle),
      .outstanding_o       (slot_outst),
      .sb_hart_busy_i      (sb_hart_busy),
      .sb_entry_busy_i     (sb_entry_busy),
      .sb_ack_i            (sb_ack_any),
      .mshr_free_i         (ms_free),
      .mshr_waiting_o      (slot_mshr_waiting),
      .mshr_wait_o         (hpm_mshr_wait),
      .rp_valid_o          (rp_valid),
      .rp_req_o            (rp_req),
      .rp_gnt_i            (rp_gnt),
      .beat_valid_i        (beat_valid),
      .beat_mshr_i         (beat_mshr),
      .beat_dword_i        (beat_dword),
      .beat_data_i         (beat_data),
      .beat_bad_i          (beat_bad),
      .beat_abort_i        (beat_abort),
      .tcm_valid_o         (pk_tcm_valid),
      .tcm_req_o           (pk_tcm_req),
      .tcm_gnt_i           (pk_tcm_gnt),
      .tcm_rsp_valid_i     (tcm_rsp_pk),
      .tcm_rsp_i           (tcm_rsp_i),
      .tcm_xrsp_valid_i    (tcm_xrsp_valid),
      .tcm_xrsp_idx_i      (tcm_xrsp_idx),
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
      .ic_invalidate_o     (ic_invalidate_o),
      .ic_invalidate_busy_i(ic_invalidate_busy_i),
      .sb_stale_valid_i    (sb_stale_valid),
      .xi_mark_valid_o     (xi_mark_valid),
      .xi_mark_line_o      (xi_mark_line),
      .xi_valid_o          (xi_valid),
      .xi_line_o           (xi_line),
      .xi_hart_o           (xi_hart),
      .xi_take_i           (xi_take),
      .xi_done_i           (xi_done),
      .xi_retry_i          (xi_retry),
      .xev_valid_o         (xev_valid),
      .xev_cause_o         (xev_cause),
      .xev_hart_o          (xev_hart),
      .xev_addr_o          (xev_addr),
      .cb_lop_valid_o      (cb_lop_valid),
      .cb_lop_kind_o       (cb_lop_kind),
      .cb_lop_line_o       (cb_lop_line),
      .cb_lop_take_i       (cb_lop_take),
      .cb_lop_done_i       (cb_lop_done),
      .cb_lop_retry_i      (lop_retry),
      .evb_valid_i         (evb_valid),
      .evb_line_i          (evb_line),
      .evb_st_busy_i       (evb_st_harts),
      .wb_wake_i           (wb_wake),
      .xl_valid_o          (xl_valid),
      .xl_line_o           (xl_line),
      .cpl_valid_o         (lsu_cpl_valid_o),
      .cpl_ready_i         (lsu_cpl_ready_i),
      .cpl_o               (lsu_cpl_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Performance-monitor taps
  // ---------------------------------------------------------------------------------------------
  if (Cfg.zihpm) begin : g_hpm
    dc_hpm_t [N-1:0] hpm_d;
    dc_hpm_t [N-1:0] hpm_q;
    logic sb_full_q;

    always_comb begin
      for (int unsigned h = 0; h < N; h++) begin
        hpm_d[h].access = hpm_access && (w_hidx == HIdxW'(h));
        hpm_d[h].miss = hpm_miss && (w_hidx == HIdxW'(h));
        hpm_d[h].mshr_wait = hpm_mshr_wait[h];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hpm_q <= '0;
        sb_full_q <= 1'b0;
      end else begin
        hpm_q <= hpm_d;
        sb_full_q <= hpm_sb_full;
      end
    end

    assign hpm_o = hpm_q;
    assign hpm_sb_full_o = sb_full_q;
    `IDSCP_ASSERT(a_hpm_miss_is_access, hpm_miss |-> hpm_access, clk_i, rst_ni)
  end else begin : g_no_hpm
    assign hpm_o = '0;
    assign hpm_sb_full_o = 1'b0;
    logic unused_hpm;
    assign unused_hpm = ^{hpm_access, hpm_miss, hpm_sb_full, hpm_mshr_wait};
  end

  // ---------------------------------------------------------------------------------------------
  // Write-back: eviction buffer on the fill port, line operation requesters, clean/flush walk
  // ---------------------------------------------------------------------------------------------
  if (Cfg.wb_dcache) begin : g_wb
    localparam int unsigned NumLopReq = 5;
    localparam int unsigned LopVictim = 0;
    localparam int unsigned LopEvict = 1;
    localparam int unsigned LopCbo = 2;
    localparam int unsigned LopMaint = 3;
    localparam int unsigned LopScrub = 4;

    logic       [NumLopReq-1:0] lq_req;
    lop_kind_e  [NumLopReq-1:0] lq_kind;
    line_addr_t [NumLopReq-1:0] lq_line;
    logic       [NumLopReq-1:0] lq_way;
    logic       [NumLopReq-1:0] lq_take;
    logic       [NumLopReq-1:0] lq_done;
    logic                       mt_valid;
    lop_kind_e                  mt_kind;
    line_addr_t                 mt_line;
    logic                       mt_way;
    logic                       evb_corr;
    logic                       evb_unc;
    addr_t                      evb_ev_addr;
    logic       [          6:0] evb_ev_syn;
    logic       [        N-1:0] evb_push_harts;

    // A push of a store's bytes carries the store's hart: its stores' waits include the entry.
    for (genvar h = 0; h < N; h++) begin : g_push_hart
      assign evb_push_harts[h] = evb_push_store && (evb_push_hart == hart_id_t'(h + 1));
    end

    idscp_dc_evb #(
        .Cfg(Cfg)
    ) u_evb (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .push_i          (evb_push),
        .push_line_i     (evb_push_line),
        .push_row_i      (evb_push_row),
        .push_strb_i     (evb_push_strb),
        .push_harts_i    (evb_push_harts),
        .free_o          (evb_free),
        .empty_o         (evb_empty),
        .freed_o         (evb_freed),
        .valid_o         (evb_valid),
        .line_o          (evb_line),
        .store_harts_o   (evb_st_harts),
        .fill_req_valid_i(ms_fill_req_valid),
        .fill_req_ready_o(ms_fill_req_ready),
        .fill_req_i      (ms_fill_req),
        .fill_rsp_valid_o(ms_fill_rsp_valid),
        .fill_rsp_o      (ms_fill_rsp),
        .mem_req_valid_o (fill_req_valid_o),
        .mem_req_ready_i (fill_req_ready_i),
        .mem_req_o       (fill_req_o),
        .mem_rsp_valid_i (fill_rsp_valid_i),
        .mem_rsp_i       (fill_rsp_i),
        .corr_valid_o    (evb_corr),
        .unc_valid_o     (evb_unc),
        .ev_addr_o       (evb_ev_addr),
        .ev_syndrome_o   (evb_ev_syn)
    );

    // Requesters, highest priority first: the fill's dirty victim (the line-write register waits
    // for it), the array's eviction request, the cache-block operations, the walk, the scrubber.
    assign lq_req[LopVictim]  = arr_vic_req;
    assign lq_kind[LopVictim] = LOP_WAY_FLUSH;
    assign lq_line[LopVictim] = arr_vic_line;
    assign lq_way[LopVictim]  = arr_vic_way;
    assign lq_req[LopEvict]   = arr_ev_req;
    assign lq_kind[LopEvict]  = LOP_WAY_FLUSH;
    assign lq_line[LopEvict]  = arr_ev_line;
    assign lq_way[LopEvict]   = arr_ev_way;
    assign lq_req[LopCbo]     = cb_lop_valid;
    assign lq_kind[LopCbo]    = cb_lop_kind;
    assign lq_line[LopCbo]    = cb_lop_line;
    assign lq_way[LopCbo]     = 1'b0;
    assign lq_req[LopMaint]   = mt_valid;
    assign lq_kind[LopMaint]  = mt_kind;
    assign lq_line[LopMaint]  = mt_line;
    assign lq_way[LopMaint]   = mt_way;
    assign lq_kind[LopScrub]  = LOP_WAY_SCRUB;

    idscp_dc_lop_arb #(
        .Cfg      (Cfg),
        .NumLopReq(NumLopReq)
    ) u_lop_arb (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (lq_req),
        .kind_i     (lq_kind),
        .line_i     (lq_line),
        .way_i      (lq_way),
        .take_o     (lq_take),
        .done_o     (lq_done),
        .lop_valid_o(lop_valid),
        .lop_kind_o (lop_kind),
        .lop_line_o (lop_line),
        .lop_way_o  (lop_way),
        .lop_take_i (lop_take),
        .lop_done_i (lop_done)
    );

    assign arr_ev_take = lq_take[LopEvict];
    assign cb_lop_take = lq_take[LopCbo];
    assign cb_lop_done = lq_done[LopCbo];

    idscp_dc_maint #(
        .Cfg(Cfg)
    ) u_maint (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clean_all_i(dc_clean_all_i),
        .flush_all_i(dc_flush_all_i),
        .busy_o     (dc_maint_busy_o),
        .vd_line_o  (vd_line),
        .vd_valid_i (vd_valid),
        .vd_dirty_i (vd_dirty),
        .lop_valid_o(mt_valid),
        .lop_kind_o (mt_kind),
        .lop_line_o (mt_line),
        .lop_way_o  (mt_way),
        .lop_take_i (lq_take[LopMaint]),
        .lop_done_i (lq_done[LopMaint]),
        .lop_retry_i(lop_retry),
        .evb_empty_i(evb_empty)
    );

    idscp_dc_scrub #(
        .Cfg(Cfg)
    ) u_scrub (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .enable_i   (scrub_enable_i),
        .interval_i (scrub_interval_i),
        .lop_valid_o(lq_req[LopScrub]),
        .lop_line_o (lq_line[LopScrub]),
        .lop_way_o  (lq_way[LopScrub]),
        .lop_take_i (lq_take[LopScrub]),
        .lop_done_i (lq_done[LopScrub]),
        .lop_retry_i(lop_retry)
    );

    // Loads waiting for a write-back or an eviction replay when an entry frees or an operation
    // ends. Events of each kind: the eviction buffer's words first; the store update pipeline's (a
    // dirty line lost, a clean line dropped, a scrubber correction) in the same cycle wait a cycle.
    assign wb_wake = evb_freed || lop_done;

    idscp_dc_wbev u_wbev_unc (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .evb_valid_i   (evb_unc),
        .evb_addr_i    (evb_ev_addr),
        .evb_syndrome_i(evb_ev_syn),
        .up_valid_i    (tev_valid),
        .up_addr_i     ({tev_line, LineOffW'(0)}),
        .up_syndrome_i (tev_syn),
        .valid_o       (wb_unc),
        .addr_o        (wb_addr),
        .syndrome_o    (wb_syn)
    );

    idscp_dc_wbev u_wbev_corr (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .evb_valid_i   (evb_corr),
        .evb_addr_i    (evb_ev_addr),
        .evb_syndrome_i(evb_ev_syn),
        .up_valid_i    (cev_valid),
        .up_addr_i     ({cev_line, LineOffW'(0)}),
        .up_syndrome_i (cev_syn),
        .valid_o       (wb_corr),
        .addr_o        (wb_corr_addr),
        .syndrome_o    (wb_corr_syn)
    );

    logic unused_lq;
    assign unused_lq = ^{lq_take[LopVictim], lq_done[LopVictim], lq_done[LopEvict]};
  end else begin : g_wt
    assign fill_req_valid_o = ms_fill_req_valid;
    assign ms_fill_req_ready = fill_req_ready_i;
    assign fill_req_o = ms_fill_req;
    assign ms_fill_rsp_valid = fill_rsp_valid_i;
    assign ms_fill_rsp = fill_rsp_i;
    assign evb_free = 1'b0;
    assign evb_empty = 1'b1;
    assign evb_freed = 1'b0;
    assign evb_valid = '0;
    assign evb_line = '0;
    assign evb_st_harts = '0;
    assign lop_valid = 1'b0;
    assign lop_kind = LOP_WAY_FLUSH;
    assign lop_line = '0;
    assign lop_way = 1'b0;
    assign arr_ev_take = 1'b0;
    assign cb_lop_take = 1'b0;
    assign cb_lop_done = 1'b0;
    assign vd_line = '0;
    assign dc_maint_busy_o = 1'b0;
    assign wb_wake = 1'b0;
    assign wb_unc = 1'b0;
    assign wb_corr = 1'b0;
    assign wb_addr = '0;
    assign wb_syn = '0;
    assign wb_corr_addr = '0;
    assign wb_corr_syn = '0;
    logic unused_wb;
    assign unused_wb = ^{dc_clean_all_i, dc_flush_all_i, scrub_enable_i, scrub_interval_i, st_wb,
                         evb_freed,
                         sb_up_wb, up_retry, xi_retry, m_inflight, up_lk_by_way, up_lk_way,
                         up_wr_twr, up_wr_tdirty, up_linv, arr_m_dirty, arr_m_tag_code,
                         arr_terr_dirty, arr_vic_req, arr_vic_line, arr_vic_way, arr_ev_req,
                         arr_ev_line, arr_ev_way, vd_valid, vd_dirty, evb_push, evb_push_line,
                         evb_push_row, evb_push_strb, evb_push_store, evb_push_hart,
                         up_mark_valid, up_mark_line, tev_valid,
                         tev_line, tev_syn, cev_valid, cev_line, cev_syn, lop_take, lop_done,
                         lop_retry, cb_lop_valid,
                         cb_lop_kind, cb_lop_line};
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  // The arrays' write stage takes one write a cycle, a fill only when it is requested.
  `IDSCP_ASSERT(a_fill_gnt, fw_gnt |-> fw_req, clk_i, rst_ni)
  `IDSCP_ASSERT(a_write_one, !(fw_gnt && up_wr_gnt), clk_i, rst_ni)

endmodule
