// idscp_dc_lsu: load-store pipeline of the data cache: stages X, M and W with the MSHRs.
// Function: X (idscp_dc_issue) accepts a pipeline request or grants the primary array port to a
// replay or a store update lookup, and offers TCM loads to the TCM port arbiter
// (idscp_dc_tcm_arb); M (idscp_dc_mstage) decodes, checks store hazards, reads the context-queue
// peek and selects the load's data source, with the fill-buffer lookup of the MSHRs
// (idscp_dc_mshr); W (idscp_dc_wstage) answers lsu_rsp, parks and commits; the response slot
// (idscp_dc_rslot) answers slot TCM loads one cycle after W; idscp_dc_status reports errors,
// bus error interrupts and idle. The cache arrays, store buffer, store update and parked slots
// are siblings in idscp_dc_top.
// Latency: lsu_rsp exactly two cycles after acceptance (three for a slot TCM load).
// Handshakes: see the sub-units; lsu_req_ready_o depends on flops only.
`include "idscp_assert.svh"

module idscp_dc_lsu #(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain,
    localparam int unsigned N = Cfg.num_cmp_harts,
    localparam int unsigned HIdxW = (N > 1) ? $clog2(N) : 1,
    localparam int unsigned MshrIdxW = (Cfg.mshrs > 1) ? $clog2(Cfg.mshrs) : 1,
    localparam int unsigned SbCntW = $clog2(Cfg.sb_entries + 1)
) (
    // Clock and reset; scan-test enable of the clock gates (Cfg.clock_gating)
    input  logic                                                       clk_i,
    input  logic                                                       rst_ni,
    input  logic                                                       test_en_i,
    // Pipeline: request (X), response (W), commit (W)
    input  logic                                                       lsu_req_valid_i,
    output logic                                                       lsu_req_ready_o,
    input  idscp_cmp_pkg::lsu_req_t                                    lsu_req_i,
    input  logic                                                       lsu_req_slot_i,
    output logic                                                       lsu_rsp_valid_o,
    output idscp_cmp_pkg::lsu_rsp_t                                    lsu_rsp_o,
    output logic                                                       lsu_rsp_next_o,
    input  logic                                                       lsu_commit_valid_i,
    input  idscp_cmp_pkg::lsu_commit_t                                 lsu_commit_i,
    input  logic                        [                       N-1:0] hart_flush_i,
    output logic                        [                       N-1:0] idle_o,
    input  idscp_pkg::epoch_t           [                       N-1:0] epoch_i,
    // Configuration
    input  idscp_pkg::seg_attr_t        [  idscp_pkg::NumSegments-1:0] seg_attr_i,
    input  idscp_pkg::fw_window_t                                      fw_window_i,
    input  logic                                                       dc_enable_i,
    input  logic                                                       prefetch_enable_i,
    input  logic                                                       dc_invalidate_i,
    // TCM data port
    output logic                                                       tcm_req_valid_o,
    input  logic                                                       tcm_req_ready_i,
    output idscp_pkg::tcm_req_t                                        tcm_req_o,
    input  logic                                                       tcm_rsp_valid_i,
    input  idscp_pkg::tcm_rsp_t                                        tcm_rsp_i,
    // Memory port: line fills and prefetches
    output logic                                                       fill_req_valid_o,
    input  logic                                                       fill_req_ready_i,
    output idscp_pkg::mem_req_t                                        fill_req_o,
    input  logic                                                       fill_rsp_valid_i,
    input  idscp_pkg::mem_rsp_t                                        fill_rsp_i,
    // Context queue: per-hart peek (read in M) and the pop of a committed pop in W
    input  idscp_pkg::ctq_peek_t        [                       N-1:0] ctq_peek_i,
    output logic                                                       ctq_pop_valid_o,
    output idscp_pkg::hart_id_t                                        ctq_pop_hart_o,
    // Errors
    output logic                        [                       N-1:0] bus_err_irq_o,
    output idscp_pkg::err_event_t                                      err_o,
    output idscp_pkg::err_event_t                                      err_upd_o,
    output idscp_pkg::err_event_t                                      fw_err_o,
    // M and W registers (store buffer, parked slots)
    output idscp_cmp_pkg::lsu_req_t                                    m_req_o,
    output idscp_dc_pkg::xop_kind_e                                    w_kind_o,
    output idscp_cmp_pkg::lsu_req_t                                    w_req_o,
    output logic                        [                   HIdxW-1:0] w_hidx_o,
    // Performance-monitor taps: committed cacheable load of hart w_hidx_o and its miss;
    // requests refused for lack of store-buffer room
    output logic                                                       hpm_access_o,
    output logic                                                       hpm_miss_o,
    output logic                                                       hpm_sb_full_o,
    // Store buffer: free entries, load lookup, TCM requests, events; committed store
    input  logic                        [                  SbCntW-1:0] sb_free_cnt_i,
    input  logic                        [                       N-1:0] sb_hart_busy_i,
    // A context-queue pop of the hart parks instead of reading the peek (redundant-thread mode)
    input  logic                        [                       N-1:0] rtm_pop_hold_i,
    input  logic                                                       sb_ld_overlap_i,
    input  logic                                                       sb_ld_fwd_i,
    input  idscp_pkg::dword_t                                          sb_ld_fwd_data_i,
    input  logic                                                       sb_tcm_valid_i,
    input  idscp_pkg::tcm_req_t                                        sb_tcm_req_i,
    output logic                                                       sb_tcm_gnt_o,
    output logic                                                       sb_tcm_rsp_o,
    input  logic                                                       sb_ack_i,
    // Stale marking of the fill path: a store acknowledge or an exclusive access's invalidation
    input  logic                                                       sb_stale_valid_i,
    input  idscp_dc_pkg::line_addr_t                                   sb_stale_line_i,
    input  logic                                                       sb_wr_err_i,
    input  idscp_pkg::hart_id_t                                        sb_wr_err_hart_i,
    input  idscp_pkg::epoch_t                                          sb_wr_err_epoch_i,
    // Hart of the store update pipeline's lookup
    input  idscp_pkg::hart_id_t                                        sb_up_hart_i,
    output logic                                                       st_valid_o,
    output logic                                                       st_to_tcm_o,
    output logic                                                       st_device_o,
    output logic                                                       st_cacheable_o,
    // Store update: lookup, fill hold, error events
    input  logic                                                       up_lk_valid_i,
    input  idscp_pkg::addr_t                                           up_lk_addr_i,
    output logic                                                       up_lk_gnt_o,
    input  logic                                                       up_fill_block_i,
    input  logic                                                       up_inv_i,
    input  logic                        [                         6:0] up_inv_syn_i,
    input  idscp_dc_pkg::line_addr_t                                   up_line_i,
    input  idscp_pkg::hart_id_t                                        up_hart_i,
    input  logic                                                       up_corr_i,
    input  idscp_pkg::addr_t                                           up_corr_addr_i,
    // Exclusive access not granted (parked slots), to the error events
    input  logic                                                       xev_valid_i,
    input  logic                        [                         2:0] xev_cause_i,
    input  idscp_pkg::hart_id_t                                        xev_hart_i,
    input  idscp_pkg::addr_t                                           xev_addr_i,
    input  logic                        [                         6:0] up_corr_syn_i,
    // Cache arrays: read port, fill writes, M-stage lookup results, way invalidation
    output logic                                                       arr_rd_o,
    output logic                                                       x_accept_o,
    output logic                                                       x_pipe_far_o,
    output idscp_pkg::addr_t                                           x_int_addr_o,
    output logic                                                       x_int_far_o,
    output logic                                                       fw_req_o,
    output logic                                                       fw_offer_o,
    output idscp_dc_pkg::line_addr_t                                   fw_line_o,
    output logic                        [ idscp_dc_pkg::LineCodeW-1:0] fw_data_o,
    input  logic                                                       fw_gnt_i,
    input  logic                                                       arr_wq_fill_i,
    input  idscp_dc_pkg::line_addr_t                                   arr_wq_line_i,
    input  logic                                                       arr_hit_i,
    input  logic                                                       arr_way_i,
    input  logic                        [     idscp_dc_pkg::CodeW-1:0] arr_word_i,
    input  logic                                                       arr_tag_err_i,
    input  logic                                                       arr_next_valid_i,
    input  logic                                                       arr_next_present_i,
    input  idscp_dc_pkg::line_addr_t                                   arr_next_line_i,
    input  logic                                                       arr_far_i,
    output logic                                                       inv_way_valid_o,
    output idscp_dc_pkg::line_addr_t                                   w_line_o,
    output logic                                                       w_way_o,
    // Parked slots: state, replay, slot write, fill beats, TCM requests, completion
    input  logic                        [                       N-1:0] slot_idle_i,
    input  logic                        [                       N-1:0] slot_outst_i,
    input  logic                                                       slot_mshr_waiting_i,
    output logic                                                       ms_free_o,
    input  logic                                                       rp_valid_i,
    input  idscp_cmp_pkg::lsu_req_t                                    rp_req_i,
    output logic                                                       rp_gnt_o,
    output logic                                                       pk_wr_valid_o,
    output idscp_dc_pkg::slot_state_e                                  pk_wr_state_o,
    output idscp_dc_pkg::slot_port_e                                   pk_wr_port_o,
    output logic                        [                MshrIdxW-1:0] pk_wr_mshr_o,
    output idscp_pkg::word_t                                           pk_wr_rdata_o,
    output logic                                                       pk_wr_fault_o,
    output idscp_riscv_pkg::exc_cause_e                                pk_wr_cause_o,
    output logic                                                       beat_valid_o,
    output logic                        [                MshrIdxW-1:0] beat_mshr_o,
    output idscp_dc_pkg::dword_sel_t                                   beat_dword_o,
    output idscp_pkg::dword_t                                          beat_data_o,
    output logic                                                       beat_bad_o,
    output logic                                                       beat_abort_o,
    input  logic                                                       pk_tcm_valid_i,
    input  idscp_pkg::tcm_req_t                                        pk_tcm_req_i,
    output logic                                                       pk_tcm_gnt_o,
    output logic                                                       pk_tcm_rsp_o,
    output logic                                                       tcm_xrsp_valid_o,
    output logic                        [                   HIdxW-1:0] tcm_xrsp_idx_o,
    input  logic                                                       cpl_valid_i,
    input  idscp_pkg::hart_id_t                                        cpl_hart_i,
    // Write-back (Cfg.wb_dcache): lines of the eviction buffer, pending eviction of a set, wake-up
    // of loads waiting for them, dirty tag error of the lookup, stale marking of pushed lines,
    // store of a write-back segment, line in flight (store update lookups)
    input  logic                        [idscp_dc_pkg::EvbEntries-1:0] evb_valid_i,
    input  idscp_dc_pkg::line_addr_t    [idscp_dc_pkg::EvbEntries-1:0] evb_line_i,
    input  logic                                                       ev_req_i,
    input  idscp_dc_pkg::line_addr_t                                   ev_line_i,
    input  logic                                                       wb_wake_i,
    input  logic                                                       up_push_may_i,
    input  idscp_dc_pkg::line_addr_t                                   up_push_line_i,
    input  logic                                                       up_push_set_i,
    input  logic                                                       arr_terr_dirty_i,
    input  logic                                                       wb_stale_valid_i,
    input  idscp_dc_pkg::line_addr_t                                   wb_stale_line_i,
    output logic                                                       st_wb_o,
    output logic                                                       m_inflight_o,
    input  logic                                                       evb_busy_i,
    // Lines of the exclusive sequences (kept out of the cache), per hart
    input  logic                        [                       N-1:0] xl_valid_i,
    input  idscp_dc_pkg::line_addr_t    [                       N-1:0] xl_line_i,
    input  logic                                                       wb_unc_i,
    input  logic                                                       wb_corr_i,
    input  idscp_pkg::addr_t                                           wb_addr_i,
    input  logic                        [                         6:0] wb_syndrome_i,
    input  idscp_pkg::addr_t                                           wb_corr_addr_i,
    input  logic                        [                         6:0] wb_corr_syndrome_i
);

  import idscp_pkg::*;
  import idscp_dc_pkg::*;
  import idscp_cmp_pkg::*;
  import idscp_riscv_pkg::*;

  `IDSCP_STATIC_ASSERT(g_cfg_check, idscp_cfg_pkg::cfg_check(Cfg), "idscp_dc_lsu: bad Cfg")

  localparam int unsigned StarveLimit = 2;

  // X and the M register
  logic                      x_tcm_valid;
  hart_id_t                  x_tcm_hart;
  addr_t                     x_tcm_addr;
  logic                      x_tcm_gnt;
  logic       [       N-1:0] tcm_x_busy;
  logic                      m_valid;
  xop_kind_e                 m_kind;
  lsu_req_t                  m_req;
  logic                      m_tcm_gnt;
  logic                      m_slot;
  logic                      fw_valid;
  // M stage
  logic                      m_to_w;
  acc_class_e                m_cls;
  exc_cause_e                m_cause;
  logic                      m_fw;
  logic                      m_to_tcm;
  logic                      m_device;
  logic                      m_cacheable;
  data_src_e                 m_src;
  dword_t                    m_dword;
  logic                      m_sb_wait;
  logic                      m_next_free;
  logic                      m_tcm_acc;
  logic                      m_wb;
  logic                      m_wb_miss;
  // MSHRs
  logic                      fb_hit;
  logic                      fb_bad;
  dword_t                    fb_data;
  logic                      ms_m_next_match;
  logic                      ms_w_next_match;
  logic                      ms_w_match;
  logic       [MshrIdxW-1:0] ms_w_match_idx;
  logic                      ms_w_beat_ready;
  logic                      ms_w_beat_next;
  logic       [       N-1:0] ms_far_ok;
  logic       [MshrIdxW-1:0] ms_free_idx;
  logic                      ms_alloc;
  line_addr_t                ms_alloc_line;
  dword_sel_t                ms_alloc_dword;
  logic       [   HIdxW-1:0] ms_alloc_hidx;
  logic                      poison;
  addr_t                     poison_addr;
  hart_id_t                  poison_hart;
  // W stage
  logic                      w_valid;
  acc_class_e                w_cls;
  line_addr_t                w_next_line;
  logic                      w_rsp_valid;
  lsu_rsp_t                  w_rsp;
  logic                      w_rsp_next;
  logic                      w_commit_valid;
  logic                      w_pipe_park;
  logic                      w_cache_word;
  logic                      w_dec_single;
  logic       [         6:0] w_dec_syndrome;
  logic                      w_fw_commit;
  logic                      w_pop_hit;
  logic                      w_store;
  logic                      r2_valid;
  logic       [   HIdxW-1:0] r2_hidx;

  assign m_req_o = m_req;
  assign fw_offer_o = fw_valid;

  // Write-back: the eviction buffer's lines (and the line pushed in this cycle, whose fills in
  // flight its stale marking drops: an allocation in this cycle would escape it) against the
  // W-stage miss, the prefetch target and the pending prefetch (a store written around as a
  // partial line write passes the eviction buffer without its line being cached), the pending
  // eviction's set against the W-stage line.
  localparam int unsigned Sets = Cfg.dc_bytes / (Cfg.dc_ways * idscp_cfg_pkg::LineBytes);
  localparam int unsigned SetIdxW = $clog2(Sets);
  logic evb_hold_w;
  logic evb_hold_pf;
  logic evb_hold_pend;
  line_addr_t pend_line;
  logic ev_block_w;
  // The W-stage line, the prefetch target and the pending prefetch against the lines of the
  // exclusive sequences.
  logic xl_hold_w;
  logic xl_hold_pf;
  logic xl_hold_pend;
  if (Cfg.wb_dcache) begin : g_wb_hold
    always_comb begin
      xl_hold_w    = 1'b0;
      xl_hold_pf   = 1'b0;
      xl_hold_pend = 1'b0;
      for (int unsigned h = 0; h < N; h++) begin
        if (xl_valid_i[h] && (xl_line_i[h] == w_line_o)) begin
          xl_hold_w = 1'b1;
        end
        if (xl_valid_i[h] && (xl_line_i[h] == w_next_line)) begin
          xl_hold_pf = 1'b1;
        end
        if (xl_valid_i[h] && (xl_line_i[h] == pend_line)) begin
          xl_hold_pend = 1'b1;
        end
      end
    end
    // The push of this cycle from the store update's flops: its line, or its set (a way
    // operation, whose line's tag comes from the corrected tag word late in the cycle).
    always_comb begin
      evb_hold_w = up_push_may_i && (up_push_line_i[SetIdxW-1:0] == w_line_o[SetIdxW-1:0])
                   && (up_push_set_i || (up_push_line_i == w_line_o));
      evb_hold_pf = up_push_may_i && (up_push_line_i[SetIdxW-1:0] == w_next_line[SetIdxW-1:0])
                    && (up_push_set_i || (up_push_line_i == w_next_line));
      evb_hold_pend = up_push_may_i && (up_push_line_i[SetIdxW-1:0] == pend_line[SetIdxW-1:0])
                      && (up_push_set_i || (up_push_line_i == pend_line));
      for (int unsigned i = 0; i < EvbEntries; i++) begin
        if (evb_valid_i[i] && (evb_line_i[i] == w_line_o)) begin
          evb_hold_w = 1'b1;
        end
        if (evb_valid_i[i] && (evb_line_i[i] == w_next_line)) begin
          evb_hold_pf = 1'b1;
        end
        if (evb_valid_i[i] && (evb_line_i[i] == pend_line)) begin
          evb_hold_pend = 1'b1;
        end
      end
    end
    assign ev_block_w = ev_req_i && (ev_line_i[SetIdxW-1:0] == w_line_o[SetIdxW-1:0]);
  end else begin : g_no_wb_hold
    assign evb_hold_w = 1'b0;
    assign evb_hold_pf = 1'b0;
    assign evb_hold_pend = 1'b0;
    assign ev_block_w = 1'b0;
    assign xl_hold_w = 1'b0;
    assign xl_hold_pf = 1'b0;
    assign xl_hold_pend = 1'b0;
    logic unused_wb;
    assign unused_wb = ^{evb_valid_i, evb_line_i, ev_req_i, ev_line_i, up_push_may_i,
                         up_push_line_i, up_push_set_i, xl_valid_i, xl_line_i, pend_line};
  end
  assign w_store = w_valid && (w_kind_o == XOP_PIPE) && (w_req_o.op == LSU_STORE);

  idscp_dc_issue #(
      .Cfg        (Cfg),
      .StarveLimit(StarveLimit)
  ) u_issue (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .lsu_req_valid_i(lsu_req_valid_i),
      .lsu_req_ready_o(lsu_req_ready_o),
      .lsu_req_i      (lsu_req_i),
      .lsu_req_slot_i (lsu_req_slot_i),
      .hart_flush_i   (hart_flush_i),
      .sb_free_cnt_i  (sb_free_cnt_i),
      .w_store_i      (w_store),
      .rp_valid_i     (rp_valid_i),
      .rp_req_i       (rp_req_i),
      .rp_gnt_o       (rp_gnt_o),
      .up_lk_valid_i  (up_lk_valid_i),
      .up_lk_addr_i   (up_lk_addr_i),
      .up_lk_hart_i   (sb_up_hart_i),
      .up_lk_gnt_o    (up_lk_gnt_o),
      .fw_valid_i     (fw_valid),
      .up_fill_block_i(up_fill_block_i),
      .fw_req_o       (fw_req_o),
      .arr_wq_fill_i  (arr_wq_fill_i),
      .arr_wq_line_i  (arr_wq_line_i),
      .arr_rd_o       (arr_rd_o),
      .x_accept_o     (x_accept_o),
      .x_pipe_far_o   (x_pipe_far_o),
      .x_int_addr_o   (x_int_addr_o),
      .x_int_far_o    (x_int_far_o),
      .ms_far_ok_i    (ms_far_ok),
      .x_tcm_valid_o  (x_tcm_valid),
      .x_tcm_hart_o   (x_tcm_hart),
      .x_tcm_addr_o   (x_tcm_addr),
      .x_tcm_gnt_i    (x_tcm_gnt),
      .m_valid_o      (m_valid),
      .m_kind_o       (m_kind),
      .m_req_o        (m_req),
      .m_tcm_gnt_o    (m_tcm_gnt),
      .m_slot_o       (m_slot),
      .sb_full_o      (hpm_sb_full_o)
  );

  idscp_dc_tcm_arb #(
      .Cfg        (Cfg),
      .StarveLimit(StarveLimit)
  ) u_tcm_arb (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .x_valid_i      (x_tcm_valid),
      .x_hart_i       (x_tcm_hart),
      .x_addr_i       (x_tcm_addr),
      .x_gnt_o        (x_tcm_gnt),
      .x_busy_o       (tcm_x_busy),
      .sb_valid_i     (sb_tcm_valid_i),
      .sb_req_i       (sb_tcm_req_i),
      .sb_gnt_o       (sb_tcm_gnt_o),
      .pk_valid_i     (pk_tcm_valid_i),
      .pk_req_i       (pk_tcm_req_i),
      .pk_gnt_o       (pk_tcm_gnt_o),
      .tcm_req_valid_o(tcm_req_valid_o),
      .tcm_req_ready_i(tcm_req_ready_i),
      .tcm_req_o      (tcm_req_o),
      .tcm_rsp_valid_i(tcm_rsp_valid_i),
      .tcm_rsp_i      (tcm_rsp_i),
      .rsp_sb_o       (sb_tcm_rsp_o),
      .rsp_pk_o       (pk_tcm_rsp_o),
      .xrsp_valid_o   (tcm_xrsp_valid_o),
      .xrsp_idx_o     (tcm_xrsp_idx_o)
  );

  idscp_dc_mstage #(
      .Cfg(Cfg)
  ) u_mstage (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .m_valid_i         (m_valid),
      .m_kind_i          (m_kind),
      .m_req_i           (m_req),
      .m_tcm_gnt_i       (m_tcm_gnt),
      .hart_flush_i      (hart_flush_i),
      .seg_attr_i        (seg_attr_i),
      .fw_window_i       (fw_window_i),
      .dc_enable_i       (dc_enable_i),
      .w_valid_i         (w_valid),
      .w_kind_i          (w_kind_o),
      .w_req_i           (w_req_o),
      .w_cls_i           (w_cls),
      .w_pop_hit_i       (w_pop_hit),
      .ctq_peek_i        (ctq_peek_i),
      .sb_ld_overlap_i   (sb_ld_overlap_i),
      .sb_ld_fwd_i       (sb_ld_fwd_i),
      .sb_ld_fwd_data_i  (sb_ld_fwd_data_i),
      .arr_hit_i         (arr_hit_i),
      .arr_next_valid_i  (arr_next_valid_i),
      .arr_next_present_i(arr_next_present_i),
      .fb_hit_i          (fb_hit),
      .fb_data_i         (fb_data),
      .ms_next_match_i   (ms_m_next_match),
      .tcm_req_ready_i   (tcm_req_ready_i),
      .m_to_w_o          (m_to_w),
      .m_cls_o           (m_cls),
      .m_cause_o         (m_cause),
      .m_fw_o            (m_fw),
      .m_to_tcm_o        (m_to_tcm),
      .m_device_o        (m_device),
      .m_cacheable_o     (m_cacheable),
      .m_src_o           (m_src),
      .m_dword_o         (m_dword),
      .m_sb_wait_o       (m_sb_wait),
      .m_next_free_o     (m_next_free),
      .m_tcm_acc_o       (m_tcm_acc),
      .m_wb_o            (m_wb),
      .m_wb_miss_o       (m_wb_miss)
  );

  idscp_dc_mshr #(
      .Cfg(Cfg)
  ) u_mshr (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .test_en_i       (test_en_i),
      .m_line_i        (m_req.addr[AddrW-1:LineOffW]),
      .m_dword_i       (m_req.addr[4:3]),
      .m_fb_hit_o      (fb_hit),
      .m_fb_bad_o      (fb_bad),
      .m_fb_data_o     (fb_data),
      .m_line_match_o  (m_inflight_o),
      .m_next_line_i   (arr_next_line_i),
      .m_next_match_o  (ms_m_next_match),
      .w_next_line_i   (w_next_line),
      .w_next_match_o  (ms_w_next_match),
      .w_line_i        (w_line_o),
      .w_dword_i       (w_req_o.addr[4:3]),
      .w_match_o       (ms_w_match),
      .w_match_idx_o   (ms_w_match_idx),
      .w_beat_ready_o  (ms_w_beat_ready),
      .w_beat_next_o   (ms_w_beat_next),
      .free_o          (ms_free_o),
      .free_idx_o      (ms_free_idx),
      .far_ok_o        (ms_far_ok),
      .alloc_i         (ms_alloc),
      .alloc_line_i    (ms_alloc_line),
      .alloc_dword_i   (ms_alloc_dword),
      .alloc_hart_i    (hart_id_t'(ms_alloc_hidx) + hart_id_t'(1)),
      .alloc_epoch_i   (epoch_i[ms_alloc_hidx]),
      .fill_req_valid_o(fill_req_valid_o),
      .fill_req_ready_i(fill_req_ready_i),
      .fill_req_o      (fill_req_o),
      .fill_rsp_valid_i(fill_rsp_valid_i),
      .fill_rsp_i      (fill_rsp_i),
      .beat_valid_o    (beat_valid_o),
      .beat_mshr_o     (beat_mshr_o),
      .beat_dword_o    (beat_dword_o),
      .beat_data_o     (beat_data_o),
      .beat_bad_o      (beat_bad_o),
      .beat_abort_o    (beat_abort_o),
      .wr_valid_o      (fw_valid),
      .wr_line_o       (fw_line_o),
      .wr_data_o       (fw_data_o),
      .wr_gnt_i        (fw_gnt_i),
      .stale_valid_i   (sb_stale_valid_i),
      .stale_line_i    (sb_stale_line_i),
      .inv_all_i       (dc_invalidate_i),
      .wb_stale_valid_i(wb_stale_valid_i),
      .wb_stale_line_i (wb_stale_line_i),
      .poison_o        (poison),
      .poison_addr_o   (poison_addr),
      .poison_hart_o   (poison_hart)
  );

  idscp_dc_wstage #(
      .Cfg(Cfg)
  ) u_wstage (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .m_to_w_i          (m_to_w),
      .m_kind_i          (m_kind),
      .m_req_i           (m_req),
      .m_cls_i           (m_cls),
      .m_cause_i         (m_cause),
      .m_fw_i            (m_fw),
      .m_to_tcm_i        (m_to_tcm),
      .m_device_i        (m_device),
      .m_cacheable_i     (m_cacheable),
      .m_src_i           (m_src),
      .m_word_i          (arr_word_i),
      .m_dword_i         (m_dword),
      .m_fb_bad_i        (fb_bad),
      .m_sb_wait_i       (m_sb_wait),
      .m_way_i           (arr_way_i),
      .m_tcm_gnt_i       (m_tcm_gnt),
      .m_tcm_acc_i       (m_tcm_acc),
      .m_slot_i          (m_slot),
      .m_next_free_i     (m_next_free),
      .m_wb_i            (m_wb),
      // A line in an MSHR or the line-write register (which serves the lookup of its write cycle
      // in M and is empty when the store reaches W) is not missing.
      .m_wb_miss_i       (m_wb_miss && !m_inflight_o),
      .m_terr_i          (arr_terr_dirty_i),
      .w_valid_o         (w_valid),
      .w_kind_o          (w_kind_o),
      .w_req_o           (w_req_o),
      .w_cls_o           (w_cls),
      .w_hidx_o          (w_hidx_o),
      .w_line_o          (w_line_o),
      .w_next_line_o     (w_next_line),
      .lsu_rsp_valid_o   (w_rsp_valid),
      .lsu_rsp_o         (w_rsp),
      .rsp_next_o        (w_rsp_next),
      .lsu_commit_valid_i(w_commit_valid),
      .lsu_commit_i      (lsu_commit_i),
      .st_valid_o        (st_valid_o),
      .st_to_tcm_o       (st_to_tcm_o),
      .st_device_o       (st_device_o),
      .st_cacheable_o    (st_cacheable_o),
      .st_wb_o           (st_wb_o),
      .sb_ack_i          (sb_ack_i),
      .sb_hart_busy_i    (sb_hart_busy_i | {N{Cfg.wb_dcache && evb_busy_i}}),
      .rtm_pop_hold_i    (rtm_pop_hold_i),
      .ms_match_i        (ms_w_match),
      .ms_match_idx_i    (ms_w_match_idx),
      .ms_beat_ready_i   (ms_w_beat_ready),
      .ms_beat_next_i    (ms_w_beat_next),
      .ms_free_i         (ms_free_o),
      .ms_free_idx_i     (ms_free_idx),
      .ms_far_ok_i       (ms_far_ok),
      .m_far_i           (arr_far_i),
      .ms_next_match_i   (ms_w_next_match),
      .ms_waiting_i      (slot_mshr_waiting_i),
      .beat_valid_i      (beat_valid_o),
      .beat_mshr_i       (beat_mshr_o),
      .beat_dword_i      (beat_dword_o),
      .beat_data_i       (beat_data_o),
      .beat_bad_i        (beat_bad_o),
      .beat_abort_i      (beat_abort_o),
      .ms_alloc_o        (ms_alloc),
      .ms_alloc_line_o   (ms_alloc_line),
      .ms_alloc_dword_o  (ms_alloc_dword),
      .ms_alloc_hidx_o   (ms_alloc_hidx),
      .prefetch_enable_i (prefetch_enable_i && dc_enable_i && !dc_invalidate_i),
      .evb_hold_i        (evb_hold_w),
      .evb_hold_pf_i     (evb_hold_pf),
      .evb_hold_pend_i   (evb_hold_pend),
      .pend_line_o       (pend_line),
      .ev_block_i        (ev_block_w),
      .xl_hold_i         (xl_hold_w),
      .xl_hold_pf_i      (xl_hold_pf),
      .xl_hold_pend_i    (xl_hold_pend),
      .wb_wake_i         (wb_wake_i),
      .pk_wr_valid_o     (pk_wr_valid_o),
      .pk_wr_state_o     (pk_wr_state_o),
      .pk_wr_port_o      (pk_wr_port_o),
      .pk_wr_mshr_o      (pk_wr_mshr_o),
      .pk_wr_rdata_o     (pk_wr_rdata_o),
      .pk_wr_fault_o     (pk_wr_fault_o),
      .pk_wr_cause_o     (pk_wr_cause_o),
      .pipe_park_o       (w_pipe_park),
      .cache_word_o      (w_cache_word),
      .dec_single_o      (w_dec_single),
      .dec_syndrome_o    (w_dec_syndrome),
      .inv_way_valid_o   (inv_way_valid_o),
      .w_way_o           (w_way_o),
      .fw_commit_o       (w_fw_commit),
      .w_pop_hit_o       (w_pop_hit),
      .ctq_pop_valid_o   (ctq_pop_valid_o),
      .ctq_pop_hart_o    (ctq_pop_hart_o),
      .hpm_access_o      (hpm_access_o),
      .hpm_miss_o        (hpm_miss_o)
  );

  idscp_dc_rslot #(
      .Cfg(Cfg)
  ) u_rslot (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .w_rsp_valid_i     (w_rsp_valid),
      .w_rsp_i           (w_rsp),
      .w_rsp_next_i      (w_rsp_next),
      .w_req_i           (w_req_o),
      .w_hidx_i          (w_hidx_o),
      .m_pipe_i          (m_valid && (m_kind == XOP_PIPE)),
      .lsu_rsp_valid_o   (lsu_rsp_valid_o),
      .lsu_rsp_o         (lsu_rsp_o),
      .lsu_rsp_next_o    (lsu_rsp_next_o),
      .lsu_commit_valid_i(lsu_commit_valid_i),
      .lsu_commit_i      (lsu_commit_i),
      .w_commit_valid_o  (w_commit_valid),
      .tcm_rsp_i         (tcm_rsp_i),
      .tcm_xrsp_valid_i  (tcm_xrsp_valid_o),
      .tcm_xrsp_idx_i    (tcm_xrsp_idx_o),
      .r2_valid_o        (r2_valid),
      .r2_hidx_o         (r2_hidx)
  );

  idscp_dc_status #(
      .Cfg(Cfg)
  ) u_status (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .m_valid_i         (m_valid),
      .m_kind_i          (m_kind),
      .m_req_i           (m_req),
      .arr_tag_err_i     (arr_tag_err_i),
      .w_valid_i         (w_valid),
      .w_kind_i          (w_kind_o),
      .w_req_i           (w_req_o),
      .w_hidx_i          (w_hidx_o),
      .w_double_i        (inv_way_valid_o),
      .w_single_i        (w_cache_word && w_dec_single),
      .w_syndrome_i      (w_dec_syndrome),
      .w_fw_commit_i     (w_fw_commit),
      .poison_i          (poison),
      .poison_addr_i     (poison_addr),
      .poison_hart_i     (poison_hart),
      .up_inv_i          (up_inv_i),
      .up_inv_syn_i      (up_inv_syn_i),
      .up_line_i         (up_line_i),
      .up_hart_i         (up_hart_i),
      .up_corr_i         (up_corr_i),
      .up_corr_addr_i    (up_corr_addr_i),
      .up_corr_syn_i     (up_corr_syn_i),
      .xev_valid_i       (xev_valid_i),
      .xev_cause_i       (xev_cause_i),
      .xev_hart_i        (xev_hart_i),
      .xev_addr_i        (xev_addr_i),
      .wb_unc_i          (wb_unc_i),
      .wb_corr_i         (wb_corr_i),
      .wb_addr_i         (wb_addr_i),
      .wb_syndrome_i     (wb_syndrome_i),
      .wb_corr_addr_i    (wb_corr_addr_i),
      .wb_corr_syndrome_i(wb_corr_syndrome_i),
      .sb_wr_err_i       (sb_wr_err_i),
      .sb_wr_err_hart_i  (sb_wr_err_hart_i),
      .sb_wr_err_epoch_i (sb_wr_err_epoch_i),
      .epoch_i           (epoch_i),
      .slot_idle_i       (slot_idle_i),
      .slot_outst_i      (slot_outst_i),
      .sb_hart_busy_i    (sb_hart_busy_i),
      .cpl_valid_i       (cpl_valid_i),
      .cpl_hart_i        (cpl_hart_i),
      .tcm_x_busy_i      (tcm_x_busy),
      .r2_valid_i        (r2_valid),
      .r2_hidx_i         (r2_hidx),
      .idle_o            (idle_o),
      .bus_err_irq_o     (bus_err_irq_o),
      .err_o             (err_o),
      .err_upd_o         (err_upd_o),
      .fw_err_o          (fw_err_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  `IDSCP_ASSERT(a_park_one_per_hart, w_pipe_park |-> slot_idle_i[w_hidx_o], clk_i, rst_ni)

endmodule
