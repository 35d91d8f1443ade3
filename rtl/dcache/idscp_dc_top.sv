// idscp_dc_top: load-store unit and data cache of the compute core.
// Function: X accepts one request per cycle and reads the banked cache arrays (and loads a TCM
// load into the TCM port's output register); M decodes the address, compares tags (and checks the
// next line in the other bank), looks up the fill buffers and the store buffer; W (idscp_dc_wstage)
// corrects SECDED, aligns the load and answers lsu_rsp, then acts on lsu_commit. Cycles without an
// accepted request serve replays of parked loads, then store update lookups; fill and store update
// writes go through the arrays' write stage (write ports independent of the lookups). Parked
// requests complete through lsu_cpl; an epoch change or a restart pulse cancels a hart's slot.
// A context-queue pop reads its hart's peek in M and answers in W like a cache hit.
// Response slot: a TCM load sent with lsu_req_slot_i (nothing behind it in the pipeline) and
// accepted by the TCM in M answers lsu_rsp_next_o in W and its data in a second lsu_rsp one cycle
// later (the TCM answers two cycles after accepting), instead of parking.
// Latency: lsu_rsp exactly two cycles after acceptance (three for a slot TCM load);
// lsu_req_ready_o depends on flops only.
// Handshakes: every *_req port holds valid and payload until accepted, all driven from flops;
// responses are never back-pressured; lsu_cpl is valid/ready from flops.
`include "idscp_assert.svh"

module idscp_dc_top #(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain,
    localparam int unsigned N = Cfg.num_cmp_harts
) (
    // Clock and reset
    input  logic                                                    clk_i,
    input  logic                                                    rst_ni,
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
    // Configuration
    input  idscp_pkg::seg_attr_t       [idscp_pkg::NumSegments-1:0] seg_attr_i,
    input  idscp_pkg::fw_window_t                                   fw_window_i,
    input  logic                                                    dc_enable_i,
    input  logic                                                    prefetch_enable_i,
    input  logic                                                    dc_invalidate_i,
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
    output idscp_pkg::err_event_t                                   fw_err_o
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
  localparam int unsigned StarveLimit = 2;
  localparam int unsigned StarveW = 2;
  localparam int unsigned Sets = Cfg.dc_bytes / (Cfg.dc_ways * idscp_cfg_pkg::LineBytes);
  localparam int unsigned IdxW = $clog2(Sets);

  function automatic logic [HIdxW-1:0] hidx(hart_id_t hart);
    return HIdxW'(hart - 1'b1);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Sub-unit wires
  // ---------------------------------------------------------------------------------------------
  // Store buffer
  logic        [   SbCntW-1:0] sb_free_cnt;
  logic        [        N-1:0] sb_hart_busy;
  logic                        sb_ld_overlap;
  logic                        sb_ld_fwd;
  dword_t                      sb_ld_fwd_data;
  logic                        sb_tcm_valid;
  tcm_req_t                    sb_tcm_req;
  logic                        sb_tcm_gnt;
  logic                        sb_ack_any;
  logic                        sb_stale_valid;
  line_addr_t                  sb_stale_line;
  logic                        sb_wr_err;
  hart_id_t                    sb_wr_err_hart;
  epoch_t                      sb_wr_err_epoch;
  logic                        sb_up_valid;
  logic        [   SbIdxW-1:0] sb_up_idx;
  dword_addr_t                 sb_up_dword;
  logic        [          7:0] sb_up_be;
  dword_t                      sb_up_data;
  hart_id_t                    sb_up_hart;
  // Store update
  logic                        up_take;
  logic                        up_done;
  logic        [   SbIdxW-1:0] up_done_idx;
  logic                        up_lk_valid;
  addr_t                       up_lk_addr;
  logic                        up_lk_gnt;
  logic                        up_wr_valid;
  line_addr_t                  up_wr_line;
  logic                        up_wr_way;
  logic        [LineCodeW-1:0] up_wr_data;
  logic                        up_wr_gnt;
  logic                        up_inv;
  logic        [          6:0] up_inv_syn;
  logic        [          2:0] up_wr_word;
  logic                        up_corr;
  addr_t                       up_corr_addr;
  logic        [          6:0] up_corr_syn;
  hart_id_t                    up_g_hart;
  logic                        up_fill_block;
  logic                        arr_up_inj;
  logic        [    CodeW-1:0] arr_up_inj_mask;
  // MSHRs
  logic                        fb_hit;
  logic                        fb_bad;
  dword_t                      fb_data;
  logic                        ms_m_next_match;
  logic                        ms_w_next_match;
  logic                        ms_w_match;
  logic        [ MshrIdxW-1:0] ms_w_match_idx;
  logic                        ms_w_beat_ready;
  logic                        ms_free;
  logic        [        N-1:0] ms_far_ok;
  logic        [ MshrIdxW-1:0] ms_free_idx;
  logic                        ms_alloc;
  line_addr_t                  ms_alloc_line;
  dword_sel_t                  ms_alloc_dword;
  logic                        beat_valid;
  logic        [ MshrIdxW-1:0] beat_mshr;
  dword_sel_t                  beat_dword;
  dword_t                      beat_data;
  logic                        beat_bad;
  logic                        beat_abort;
  logic                        fw_valid;
  logic                        fw_req;
  line_addr_t                  fw_line;
  logic        [LineCodeW-1:0] fw_data;
  logic                        fw_gnt;
  logic                        arr_wq_fill;
  line_addr_t                  arr_wq_line;
  logic                        poison_evt;
  addr_t                       poison_addr;
  hart_id_t                    poison_hart;
  // Array
  logic                        arr_rd;
  logic                        arr_hit;
  logic                        arr_way;
  logic        [    CodeW-1:0] arr_word;
  logic        [LineCodeW-1:0] arr_row;
  logic                        arr_tag_err;
  logic                        arr_next_valid;
  logic                        arr_next_present;
  line_addr_t                  arr_next_line;
  logic                        arr_far;
  logic                        x_pipe_far;
  logic                        x_int_far;
  addr_t                       x_int_addr;
  // Parked slots
  logic        [        N-1:0] slot_idle;
  logic        [        N-1:0] slot_outst;
  logic                        slot_mshr_waiting;
  logic                        rp_valid;
  lsu_req_t                    rp_req;
  logic                        rp_gnt;
  logic                        pk_tcm_valid;
  tcm_req_t                    pk_tcm_req;
  logic                        pk_tcm_gnt;
  // W stage
  logic                        w_valid;
  xop_kind_e                   w_kind;
  lsu_req_t                    w_req;
  acc_class_e                  w_cls;
  logic        [    HIdxW-1:0] w_hidx;
  line_addr_t                  w_line;
  line_addr_t                  w_next_line;
  logic                        st_valid;
  logic                        st_to_tcm;
  logic                        st_device;
  logic                        st_cacheable;
  logic                        pk_wr_valid;
  slot_state_e                 pk_wr_state;
  slot_port_e                  pk_wr_port;
  logic        [ MshrIdxW-1:0] pk_wr_mshr;
  word_t                       pk_wr_rdata;
  logic                        pk_wr_fault;
  exc_cause_e                  pk_wr_cause;
  logic                        w_pipe_park;
  logic                        dec_single;
  logic        [          6:0] dec_syndrome;
  logic                        inv_way_valid;
  logic                        w_way;
  logic                        w_fw_commit;
  logic                        w_cache_word;
  logic                        w_pop_hit;
  // TCM port
  logic                        tcm_rsp_sb;
  logic                        tcm_rsp_pk;
  logic                        tcm_xrsp_valid;
  logic        [    HIdxW-1:0] tcm_xrsp_idx;
  logic        [        N-1:0] tcm_x_busy;

  // ---------------------------------------------------------------------------------------------
  // X: acceptance and the primary array port
  // ---------------------------------------------------------------------------------------------
  logic                        force_free_q;
  logic        [  StarveW-1:0] starve_q;
  logic                        x_accept;
  logic                        x_keep;
  logic                        x_valid;
  xop_kind_e                   x_kind;
  lsu_req_t                    x_req;
  logic                        x_tcm_cand;
  logic                        x_tcm_gnt;
  logic                        int_wait;  // an internal array user is waiting

  logic                        m_store_q_w;  // a pipeline store in M
  logic                        w_store_q_w;  // a pipeline store in W

  // One store-buffer entry is kept for each store in M and W and for the one in X.
  assign lsu_req_ready_o = (sb_free_cnt > (SbCntW'(m_store_q_w) + SbCntW'(w_store_q_w)))
                           && !force_free_q;
  assign x_accept = lsu_req_valid_i && lsu_req_ready_o;
  assign x_keep = x_accept && !hart_flush_i[hidx(lsu_req_i.hart)];

  // A fill must not replace the way of a line that a store update holds from its lookup request
  // to its write: fills to that set wait. Conversely the store update does not look its line up
  // while the write stage writes a fill of that set (the lookup would read the old row).
  logic up_lk_block;
  assign fw_req = fw_valid && !up_fill_block;
  assign up_lk_block = arr_wq_fill && (arr_wq_line[IdxW-1:0] == up_lk_addr[LineOffW+:IdxW]);

  // Free cycles of the primary port: replay, then store update lookup.
  assign rp_gnt = rp_valid && !x_accept;
  assign up_lk_gnt = up_lk_valid && !x_accept && !rp_valid && !up_lk_block;

  always_comb begin
    x_valid = x_keep || rp_gnt || up_lk_gnt;
    x_kind  = XOP_PIPE;
    x_req   = lsu_req_i;
    if (!x_accept) begin
      if (rp_valid) begin
        x_kind = XOP_REPLAY;
        x_req  = rp_req;
      end else begin
        x_kind = XOP_UPDATE;
        x_req = '0;
        x_req.hart = sb_up_hart;
        x_req.op = LSU_LOAD;
        x_req.size = 2'd3;
        x_req.addr = up_lk_addr;
      end
    end
  end

  assign arr_rd = x_accept || rp_gnt || up_lk_gnt;
  // Prefetch target of the lookup: line + 3 (far) for a load of an odd word while the MSHRs allow
  // far prefetches for its hart, else line + 1 (from flops and the low address bits). The array
  // forms the read rows of the pipeline request and of the internal user apart and selects them
  // by x_accept last: the pipeline's valid arrives as late as its address.
  assign x_int_addr = rp_valid ? rp_req.addr : up_lk_addr;
  assign x_pipe_far = lsu_req_i.addr[2] && ms_far_ok[hidx(lsu_req_i.hart)];
  assign x_int_far = rp_valid && rp_req.addr[2] && ms_far_ok[hidx(rp_req.hart)];

  // Starvation guard: a replay or store update lookup that lost to the pipeline for
  // StarveLimit + 1 cycles takes the next cycle (lsu_req_ready_o low for one cycle). Writes never
  // wait for the lookups (separate write ports).
  logic rd_starve;
  assign int_wait = rp_valid || up_lk_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      starve_q <= '0;
      force_free_q <= 1'b0;
    end else begin
      force_free_q <= rd_starve;
      if (rd_starve || !(int_wait && x_accept)) begin
        starve_q <= '0;
      end else begin
        starve_q <= starve_q + 1'b1;
      end
    end
  end
  assign rd_starve = int_wait && x_accept && (starve_q == StarveW'(StarveLimit));

  // ---------------------------------------------------------------------------------------------
  // TCM port
  // ---------------------------------------------------------------------------------------------
  // Speculative: the flush of the hart is not looked at (a TCM read has no side effect). The load
  // enters the port's output register (presented from M) unless it is busy or another TCM load of
  // the hart is in flight; its response completes the parked load.
  assign x_tcm_cand = (x_accept || rp_gnt) && (x_req.op == LSU_LOAD)
                      && (x_req.addr[AddrW-1:TcmWindowBits+1] == '0);

  idscp_dc_tcm_arb #(
      .Cfg        (Cfg),
      .StarveLimit(StarveLimit)
  ) u_tcm_arb (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .x_valid_i      (x_tcm_cand),
      .x_hart_i       (x_req.hart),
      .x_addr_i       (x_req.addr),
      .x_gnt_o        (x_tcm_gnt),
      .x_busy_o       (tcm_x_busy),
      .sb_valid_i     (sb_tcm_valid),
      .sb_req_i       (sb_tcm_req),
      .sb_gnt_o       (sb_tcm_gnt),
      .pk_valid_i     (pk_tcm_valid),
      .pk_req_i       (pk_tcm_req),
      .pk_gnt_o       (pk_tcm_gnt),
      .tcm_req_valid_o(tcm_req_valid_o),
      .tcm_req_ready_i(tcm_req_ready_i),
      .tcm_req_o      (tcm_req_o),
      .tcm_rsp_valid_i(tcm_rsp_valid_i),
      .tcm_rsp_i      (tcm_rsp_i),
      .rsp_sb_o       (tcm_rsp_sb),
      .rsp_pk_o       (tcm_rsp_pk),
      .xrsp_valid_o   (tcm_xrsp_valid),
      .xrsp_idx_o     (tcm_xrsp_idx)
  );

  // ---------------------------------------------------------------------------------------------
  // M stage
  // ---------------------------------------------------------------------------------------------
  logic                   m_valid_q;
  xop_kind_e              m_kind_q;
  lsu_req_t               m_req_q;
  logic                   m_tcm_gnt_q;
  logic                   m_slot_q;
  logic       [HIdxW-1:0] m_hidx;
  logic                   m_drop;
  line_addr_t             m_line;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_valid_q <= 1'b0;
    end else begin
      m_valid_q <= x_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (x_valid) begin
      m_kind_q <= x_kind;
      m_req_q <= x_req;
      m_tcm_gnt_q <= x_tcm_gnt;
      m_slot_q <= x_accept && lsu_req_slot_i;
    end
  end

  assign m_hidx = hidx(m_req_q.hart);
  assign m_drop = (m_kind_q == XOP_PIPE) && hart_flush_i[m_hidx];
  assign m_line = m_req_q.addr[AddrW-1:LineOffW];

  acc_class_e m_cls;
  exc_cause_e m_cause;
  logic       m_fw;
  logic       m_to_tcm;
  logic       m_device;
  logic       m_cacheable;

  idscp_dc_decode #(
      .Cfg(Cfg)
  ) u_decode (
      .req_i      (m_req_q),
      .seg_attr_i (seg_attr_i),
      .fw_window_i(fw_window_i),
      .dc_enable_i(dc_enable_i),
      .cls_o      (m_cls),
      .cause_o    (m_cause),
      .firewall_o (m_fw),
      .to_tcm_o   (m_to_tcm),
      .device_o   (m_device),
      .cacheable_o(m_cacheable)
  );

  // A store of the same hart in W (older, entering the store buffer at the end of this cycle)
  // that overlaps the load: the load waits and replays.
  logic      m_w_store_hazard;
  logic      m_is_load;
  logic      m_sb_wait;
  data_src_e m_src;
  logic      m_next_free;

  assign m_is_load = (m_cls == CLS_CACHE) || (m_cls == CLS_TCM_LOAD);
  assign m_w_store_hazard = w_valid && (w_kind == XOP_PIPE) && (w_cls == CLS_STORE)
                            && (w_req.hart == m_req_q.hart)
                            && (w_req.addr[AddrW-1:3] == m_req_q.addr[AddrW-1:3])
                            && ((lane_be(
      w_req.addr[2:0], w_req.size
  ) & lane_be(
      m_req_q.addr[2:0], m_req_q.size
  )) != 8'h00);
  // Uncached loads issue after their own hart's stores drain; an overlapping entry of another
  // hart makes them wait and replay too (its store is not visible before its acknowledge).
  assign m_sb_wait = (m_is_load && (m_w_store_hazard || (sb_ld_overlap && !sb_ld_fwd)))
                     || ((m_cls == CLS_UNC_LOAD) && sb_ld_overlap);

  // Context-queue pop: reads its hart's peek in M (idscp_dc_ctq_pop); the result only feeds the
  // W register. A pop by a hart that is not a destination becomes a precise fault.
  logic       m_pop;
  logic       m_pop_hit;
  logic       m_pop_fault;
  word_t      m_pop_word;
  acc_class_e m_cls_w;
  dword_t     m_dword;

  idscp_dc_ctq_pop #(
      .Cfg(Cfg)
  ) u_ctq_pop (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .m_valid_i    (m_valid_q && (m_kind_q == XOP_PIPE)),
      .m_fast_page_i(m_cls == CLS_FP),
      .m_req_i      (m_req_q),
      .m_hidx_i     (m_hidx),
      .w_pop_hit_i  (w_pop_hit),
      .w_hart_i     (w_req.hart),
      .ctq_peek_i   (ctq_peek_i),
      .pop_o        (m_pop),
      .hit_o        (m_pop_hit),
      .fault_o      (m_pop_fault),
      .word_o       (m_pop_word)
  );

  assign m_cls_w = m_pop_fault ? CLS_FAULT : m_cls;

  always_comb begin
    m_dword = fb_data;
    if (m_src == SRC_SB) begin
      m_dword = sb_ld_fwd_data;
    end else if (m_src == SRC_CTQ) begin
      m_dword = {m_pop_word, m_pop_word};
    end
  end

  always_comb begin
    m_src = SRC_NONE;
    if (m_pop_hit) begin
      m_src = SRC_CTQ;
    end else if (m_is_load && !m_sb_wait) begin
      if (sb_ld_fwd) begin
        m_src = SRC_SB;
      end else if (m_cls == CLS_TCM_LOAD) begin
        m_src = SRC_NONE;  // the TCM data arrives after W
      end else if (arr_hit) begin
        m_src = SRC_CACHE;
      end else if (fb_hit) begin
        m_src = SRC_FB;
      end
    end
  end

  // Next line: checked in the other tag bank and not cached, and no fill of it in the MSHRs.
  assign m_next_free = arr_next_valid && !arr_next_present && !ms_m_next_match;

  // Store update lookups end in M (their result goes to the store update).
  logic m_to_w;
  assign m_to_w = m_valid_q && !m_drop && (m_kind_q != XOP_UPDATE);
  assign m_store_q_w = m_valid_q && (m_kind_q == XOP_PIPE) && (m_req_q.op == LSU_STORE);
  assign w_store_q_w = w_valid && (w_kind == XOP_PIPE) && (w_req.op == LSU_STORE);

  // The TCM load loaded into the port's output register in X is presented in M: accepted now, it
  // is answered exactly two cycles later (in the cycle after W).
  logic m_tcm_acc;
  assign m_tcm_acc = m_tcm_gnt_q && tcm_req_ready_i;

  // ---------------------------------------------------------------------------------------------
  // W stage
  // ---------------------------------------------------------------------------------------------
  logic                 w_rsp_valid;
  lsu_rsp_t             w_rsp;
  logic                 w_rsp_next;
  logic                 r2_valid_q;
  hart_id_t             r2_hart_q;
  logic     [HIdxW-1:0] r2_hidx_q;
  logic     [      2:0] r2_off_q;
  logic     [      1:0] r2_size_q;
  logic                 r2_unsigned_q;
  logic                 r2_bad;
  lsu_rsp_t             r2_rsp;
  idscp_dc_wstage #(
      .Cfg(Cfg)
  ) u_wstage (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .m_to_w_i          (m_to_w),
      .m_kind_i          (m_kind_q),
      .m_req_i           (m_req_q),
      .m_cls_i           (m_cls_w),
      .m_cause_i         (m_cause),
      .m_fw_i            (m_fw),
      .m_to_tcm_i        (m_to_tcm),
      .m_device_i        (m_device),
      .m_cacheable_i     (m_cacheable),
      .m_src_i           (m_src),
      .m_word_i          (arr_word),
      .m_dword_i         (m_dword),
      .m_fb_bad_i        (fb_bad),
      .m_sb_wait_i       (m_sb_wait),
      .m_way_i           (arr_way),
      .m_tcm_gnt_i       (m_tcm_gnt_q),
      .m_tcm_acc_i       (m_tcm_acc),
      .m_slot_i          (m_slot_q),
      .m_next_free_i     (m_next_free),
      .w_valid_o         (w_valid),
      .w_kind_o          (w_kind),
      .w_req_o           (w_req),
      .w_cls_o           (w_cls),
      .w_hidx_o          (w_hidx),
      .w_line_o          (w_line),
      .w_next_line_o     (w_next_line),
      .lsu_rsp_valid_o   (w_rsp_valid),
      .lsu_rsp_o         (w_rsp),
      .rsp_next_o        (w_rsp_next),
      .lsu_commit_valid_i(lsu_commit_valid_i && !r2_valid_q),
      .lsu_commit_i      (lsu_commit_i),
      .st_valid_o        (st_valid),
      .st_to_tcm_o       (st_to_tcm),
      .st_device_o       (st_device),
      .st_cacheable_o    (st_cacheable),
      .sb_ack_i          (sb_ack_any),
      .sb_hart_busy_i    (sb_hart_busy),
      .ms_match_i        (ms_w_match),
      .ms_match_idx_i    (ms_w_match_idx),
      .ms_beat_ready_i   (ms_w_beat_ready),
      .ms_free_i         (ms_free),
      .ms_free_idx_i     (ms_free_idx),
      .ms_far_ok_i       (ms_far_ok),
      .m_far_i           (arr_far),
      .ms_next_match_i   (ms_w_next_match),
      .ms_waiting_i      (slot_mshr_waiting),
      .beat_valid_i      (beat_valid),
      .beat_mshr_i       (beat_mshr),
      .beat_dword_i      (beat_dword),
      .beat_abort_i      (beat_abort),
      .ms_alloc_o        (ms_alloc),
      .ms_alloc_line_o   (ms_alloc_line),
      .ms_alloc_dword_o  (ms_alloc_dword),
      .prefetch_enable_i (prefetch_enable_i && dc_enable_i),
      .pk_wr_valid_o     (pk_wr_valid),
      .pk_wr_state_o     (pk_wr_state),
      .pk_wr_port_o      (pk_wr_port),
      .pk_wr_mshr_o      (pk_wr_mshr),
      .pk_wr_rdata_o     (pk_wr_rdata),
      .pk_wr_fault_o     (pk_wr_fault),
      .pk_wr_cause_o     (pk_wr_cause),
      .pipe_park_o       (w_pipe_park),
      .cache_word_o      (w_cache_word),
      .dec_single_o      (dec_single),
      .dec_syndrome_o    (dec_syndrome),
      .inv_way_valid_o   (inv_way_valid),
      .w_way_o           (w_way),
      .fw_commit_o       (w_fw_commit),
      .w_pop_hit_o       (w_pop_hit),
      .ctq_pop_valid_o   (ctq_pop_valid_o),
      .ctq_pop_hart_o    (ctq_pop_hart_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Response slot: the TCM data of a W load answered rsp_next (kept by the pipeline's commit)
  // ---------------------------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r2_valid_q <= 1'b0;
    end else begin
      r2_valid_q <= w_rsp_next && lsu_commit_valid_i && lsu_commit_i.commit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_rsp_next) begin
      r2_hart_q     <= w_req.hart;
      r2_hidx_q     <= w_hidx;
      r2_off_q      <= w_req.addr[2:0];
      r2_size_q     <= w_req.size;
      r2_unsigned_q <= w_req.is_unsigned;
    end
  end

  // A poisoned or failed TCM read is a load access fault (as on the parked path).
  assign r2_bad = tcm_rsp_i.poison || tcm_rsp_i.error;
  always_comb begin
    r2_rsp = '0;
    r2_rsp.hart = r2_hart_q;
    r2_rsp.status = r2_bad ? LSU_FAULT : LSU_DONE;
    r2_rsp.rdata = r2_bad ? '0 : load_align(tcm_rsp_i.rdata, r2_off_q, r2_size_q, r2_unsigned_q);
    r2_rsp.cause = EXC_LOAD_ACCESS;
  end

  // The pipeline has nothing behind a slot load: W holds no pipeline request in the r2 cycle.
  assign lsu_rsp_valid_o = w_rsp_valid || r2_valid_q;
  assign lsu_rsp_o = r2_valid_q ? r2_rsp : w_rsp;
  assign lsu_rsp_next_o = w_rsp_next;

  // ---------------------------------------------------------------------------------------------
  // Sub-units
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
      .m_next_valid_o  (arr_next_valid),
      .m_next_present_o(arr_next_present),
      .m_next_line_o   (arr_next_line),
      .m_far_o         (arr_far),
      .inv_all_i       (dc_invalidate_i),
      .inv_way_valid_i (inv_way_valid),
      .inv_way_line_i  (w_line),
      .inv_way_i       (w_way)
  );

  idscp_dc_mshr #(
      .Cfg(Cfg)
  ) u_mshr (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .m_line_i        (m_line),
      .m_dword_i       (m_req_q.addr[4:3]),
      .m_fb_hit_o      (fb_hit),
      .m_fb_bad_o      (fb_bad),
      .m_fb_data_o     (fb_data),
      .m_next_line_i   (arr_next_line),
      .m_next_match_o  (ms_m_next_match),
      .w_next_line_i   (w_next_line),
      .w_next_match_o  (ms_w_next_match),
      .w_line_i        (w_line),
      .w_dword_i       (w_req.addr[4:3]),
      .w_match_o       (ms_w_match),
      .w_match_idx_o   (ms_w_match_idx),
      .w_beat_ready_o  (ms_w_beat_ready),
      .free_o          (ms_free),
      .free_idx_o      (ms_free_idx),
      .far_ok_o        (ms_far_ok),
      .alloc_i         (ms_alloc),
      .alloc_line_i    (ms_alloc_line),
      .alloc_dword_i   (ms_alloc_dword),
      .alloc_hart_i    (w_req.hart),
      .alloc_epoch_i   (epoch_i[w_hidx]),
      .fill_req_valid_o(fill_req_valid_o),
      .fill_req_ready_i(fill_req_ready_i),
      .fill_req_o      (fill_req_o),
      .fill_rsp_valid_i(fill_rsp_valid_i),
      .fill_rsp_i      (fill_rsp_i),
      .beat_valid_o    (beat_valid),
      .beat_mshr_o     (beat_mshr),
      .beat_dword_o    (beat_dword),
      .beat_data_o     (beat_data),
      .beat_bad_o      (beat_bad),
      .beat_abort_o    (beat_abort),
      .wr_valid_o      (fw_valid),
      .wr_line_o       (fw_line),
      .wr_data_o       (fw_data),
      .wr_gnt_i        (fw_gnt),
      .stale_valid_i   (sb_stale_valid),
      .stale_line_i    (sb_stale_line),
      .inv_all_i       (dc_invalidate_i),
      .poison_o        (poison_evt),
      .poison_addr_o   (poison_addr),
      .poison_hart_o   (poison_hart)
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
      .ld_hart_i      (m_req_q.hart),
      .ld_addr_i      (m_req_q.addr),
      .ld_size_i      (m_req_q.size),
      .ld_overlap_o   (sb_ld_overlap),
      .ld_fwd_o       (sb_ld_fwd),
      .ld_fwd_data_o  (sb_ld_fwd_data),
      .free_cnt_o     (sb_free_cnt),
      .hart_busy_o    (sb_hart_busy),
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
      .up_take_i      (up_take),
      .up_done_i      (up_done),
      .up_done_idx_i  (up_done_idx)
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
      .take_o         (up_take),
      .done_o         (up_done),
      .done_idx_o     (up_done_idx),
      .lk_valid_o     (up_lk_valid),
      .lk_addr_o      (up_lk_addr),
      .lk_gnt_i       (up_lk_gnt),
      .m_hit_i        (arr_hit),
      .m_way_i        (arr_way),
      .m_row_i        (arr_row),
      .wr_valid_o     (up_wr_valid),
      .wr_line_o      (up_wr_line),
      .wr_way_o       (up_wr_way),
      .wr_data_o      (up_wr_data),
      .wr_gnt_i       (up_wr_gnt),
      .wr_word_o      (up_wr_word),
      .wr_inj_i       (arr_up_inj),
      .wr_inj_mask_i  (arr_up_inj_mask),
      .inv_valid_o    (up_inv),
      .inv_syndrome_o (up_inv_syn),
      .g_hart_o       (up_g_hart),
      .corr_valid_o   (up_corr),
      .corr_addr_o    (up_corr_addr),
      .corr_syndrome_o(up_corr_syn),
      .fill_line_i    (fw_line),
      .fill_block_o   (up_fill_block)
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
      .slot_idle_o         (slot_idle),
      .outstanding_o       (slot_outst),
      .sb_hart_busy_i      (sb_hart_busy),
      .sb_ack_i            (sb_ack_any),
      .mshr_free_i         (ms_free),
      .mshr_waiting_o      (slot_mshr_waiting),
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
      .cpl_valid_o         (lsu_cpl_valid_o),
      .cpl_ready_i         (lsu_cpl_ready_i),
      .cpl_o               (lsu_cpl_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Errors, interrupts, idle
  // ---------------------------------------------------------------------------------------------
  logic     [3:0]       ev_valid;
  hart_id_t [3:0]       ev_hart;
  addr_t    [3:0]       ev_addr;
  logic     [3:0][15:0] ev_syn;
  logic                 w_double;

  // Kinds: 0 double-bit (a load's word, else the store update's doubleword), 1 poisoned fill,
  // 2 tag parity, 3 single-bit.
  assign w_double = inv_way_valid;
  assign ev_valid[0] = w_double || up_inv;
  assign ev_valid[1] = poison_evt;
  assign ev_valid[2] = m_valid_q && arr_tag_err;
  assign ev_valid[3] = w_cache_word && dec_single;
  assign ev_hart = {w_req.hart, m_req_q.hart, poison_hart, w_double ? w_req.hart : up_g_hart};
  assign ev_addr = {
    w_req.addr, m_req_q.addr, poison_addr, w_double ? w_req.addr : {up_wr_line, {LineOffW{1'b0}}}
  };
  assign ev_syn = {
    {9'h0, dec_syndrome}, 16'h0, 16'h0, w_double ? {9'h0, dec_syndrome} : {9'h0, up_inv_syn}
  };

  idscp_dc_errlog u_errlog (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ev_valid_i   (ev_valid),
      .ev_hart_i    (ev_hart),
      .ev_addr_i    (ev_addr),
      .ev_syndrome_i(ev_syn),
      .err_o        (err_o)
  );

  // Store update merge corrections: their own event port, at most one update a cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_upd_o <= '0;
    end else begin
      err_upd_o <= '0;
      if (up_corr) begin
        err_upd_o.valid    <= 1'b1;
        err_upd_o.src      <= ERR_SRC_DC;
        err_upd_o.sev      <= SEV_CORRECTED;
        err_upd_o.hart     <= up_g_hart;
        err_upd_o.addr     <= up_corr_addr;
        err_upd_o.syndrome <= {9'h0, up_corr_syn};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fw_err_o <= '0;
      bus_err_irq_o <= '0;
    end else begin
      fw_err_o <= '0;
      if (w_fw_commit) begin
        fw_err_o.valid <= 1'b1;
        fw_err_o.src   <= ERR_SRC_FIREWALL;
        fw_err_o.sev   <= SEV_UNCORRECTED;
        fw_err_o.hart  <= w_req.hart;
        fw_err_o.addr  <= w_req.addr;
      end
      for (int unsigned h = 0; h < N; h++) begin
        bus_err_irq_o[h] <= sb_wr_err && (sb_wr_err_hart == hart_id_t'(h + 1))
                            && (sb_wr_err_epoch == epoch_i[h]);
      end
    end
  end

  for (genvar h = 0; h < N; h++) begin : g_idle
    logic m_mine;
    logic w_mine;
    logic cpl_mine;
    assign m_mine = m_valid_q && (m_kind_q == XOP_PIPE) && (m_hidx == HIdxW'(h));
    assign w_mine = w_valid && (w_kind == XOP_PIPE) && (w_hidx == HIdxW'(h));
    // A completion held in the lsu_cpl register still belongs to the hart until accepted.
    assign cpl_mine = lsu_cpl_valid_o && (lsu_cpl_o.hart == hart_id_t'(h + 1));
    assign idle_o[h] = slot_idle[h] && !slot_outst[h] && !sb_hart_busy[h] && !m_mine && !w_mine
                       && !cpl_mine && !tcm_x_busy[h] && !(r2_valid_q && (r2_hidx_q == HIdxW'(h)));
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  `IDSCP_ASSERT(a_req_hart,
                lsu_req_valid_i |-> ((lsu_req_i.hart != '0) && (lsu_req_i.hart <= hart_id_t'(N))),
                clk_i, rst_ni)
  `IDSCP_ASSERT(a_park_one_per_hart, w_pipe_park |-> slot_idle[w_hidx], clk_i, rst_ni)
  // The pipeline traps misaligned accesses in X and never sends them.
  logic req_aligned;
  assign req_aligned = ({1'b0, lsu_req_i.addr[1:0]} & ((3'b001 << lsu_req_i.size) - 3'b001))
                       == 3'b000;
  `IDSCP_ASSERT(a_req_aligned, lsu_req_valid_i |-> req_aligned, clk_i, rst_ni)
  `IDSCP_ASSERT(a_primary_onehot0, $onehot0({x_accept, rp_gnt, up_lk_gnt}), clk_i, rst_ni)
  // Pops come only from pipeline requests (never replays or store update lookups).
  `IDSCP_ASSERT(a_pop_pipe, (m_valid_q && m_pop) |-> (m_kind_q == XOP_PIPE), clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(a_pop_known, ctq_pop_valid_o, clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(a_rsp_valid_known, lsu_rsp_valid_o, clk_i, rst_ni)
  // The TCM answers the slot load exactly in the r2 cycle, and W is free of pipeline responses.
  `IDSCP_ASSERT(a_r2_data, r2_valid_q |-> (tcm_xrsp_valid && (tcm_xrsp_idx == r2_hidx_q)), clk_i,
                rst_ni)
  `IDSCP_ASSERT(a_r2_alone, r2_valid_q |-> !w_rsp_valid, clk_i, rst_ni)
  `IDSCP_ASSERT(a_next_slot_free, w_rsp_next |-> !(m_valid_q && (m_kind_q == XOP_PIPE)), clk_i,
                rst_ni)
  `IDSCP_ASSERT_KNOWN(a_ready_known, lsu_req_ready_o, clk_i, rst_ni)

endmodule
