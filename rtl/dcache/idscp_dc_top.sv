// idscp_dc_top: load-store unit and data cache of the compute core.
// Function: X accepts one request per cycle and drives the cache arrays (and the TCM port for
// TCM loads); M decodes the address, compares tags, looks up the fill buffers and the store
// buffer; W corrects SECDED, aligns the load and answers lsu_rsp (DONE, PARKED, FAULT), then acts
// on lsu_commit: stores enter the store buffer, parked requests enter their hart's slot, misses
// allocate or join an MSHR. Free array cycles serve fill-buffer writes, replays of parked loads
// and prefetch probes, in that order. Parked requests complete through lsu_cpl.
// Latency: lsu_rsp exactly two cycles after acceptance; lsu_req_ready_o depends on flops only.
// Handshakes: every *_req port holds valid and payload until accepted; responses are never
// back-pressured; lsu_cpl is valid/ready from flops.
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
    output logic                                                    lsu_rsp_valid_o,
    output idscp_cmp_pkg::lsu_rsp_t                                 lsu_rsp_o,
    input  logic                                                    lsu_commit_valid_i,
    input  idscp_cmp_pkg::lsu_commit_t                              lsu_commit_i,
    output logic                                                    lsu_cpl_valid_o,
    input  logic                                                    lsu_cpl_ready_i,
    output idscp_cmp_pkg::lsu_cpl_t                                 lsu_cpl_o,
    input  logic                       [                     N-1:0] hart_flush_i,
    output logic                       [                     N-1:0] idle_o,
    input  idscp_pkg::epoch_t          [                     N-1:0] epoch_i,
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
    input  idscp_pkg::rb_rsp_t                                      fp_rsp_i,
    // Errors
    output logic                       [                     N-1:0] bus_err_irq_o,
    output idscp_pkg::err_event_t                                   err_o,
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
  localparam int unsigned StarveLimit = 2;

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
  logic                        sb_ack_cacheable;
  line_addr_t                  sb_ack_line;
  logic                        sb_wr_err;
  hart_id_t                    sb_wr_err_hart;
  epoch_t                      sb_wr_err_epoch;
  // MSHRs
  logic                        fb_hit;
  logic                        fb_bad;
  dword_t                      fb_data;
  logic                        ms_w_match;
  logic        [ MshrIdxW-1:0] ms_w_match_idx;
  logic                        ms_w_beat_ready;
  logic                        ms_free;
  logic                        ms_free2;
  logic        [ MshrIdxW-1:0] ms_free_idx;
  logic                        ms_alloc;
  line_addr_t                  ms_alloc_line;
  logic                        beat_valid;
  logic        [ MshrIdxW-1:0] beat_mshr;
  dword_sel_t                  beat_dword;
  dword_t                      beat_data;
  logic                        beat_bad;
  logic                        beat_abort;
  logic                        fw_valid;
  line_addr_t                  fw_line;
  logic        [LineCodeW-1:0] fw_data;
  logic                        fw_gnt;
  logic                        poison_evt;
  addr_t                       poison_addr;
  hart_id_t                    poison_hart;
  // Array
  logic                        arr_rd;
  addr_t                       arr_rd_addr;
  logic                        arr_hit;
  logic                        arr_way;
  logic        [    CodeW-1:0] arr_word;
  logic                        arr_tag_err;
  logic                        inv_way_valid;
  // Parked slots
  logic        [        N-1:0] slot_idle;
  logic        [        N-1:0] slot_outst;
  logic                        rp_valid;
  lsu_req_t                    rp_req;
  logic                        rp_gnt;
  logic                        pk_tcm_valid;
  tcm_req_t                    pk_tcm_req;
  logic                        pk_tcm_gnt;
  logic                        pk_wr_valid;
  slot_state_e                 pk_wr_state;
  slot_port_e                  pk_wr_port;
  logic        [ MshrIdxW-1:0] pk_wr_mshr;
  word_t                       pk_wr_rdata;
  logic                        pk_wr_fault;
  exc_cause_e                  pk_wr_cause;
  // Prefetcher
  logic                        pf_valid;
  logic        [    HIdxW-1:0] pf_idx;
  line_addr_t                  pf_line;
  logic                        pf_gnt;
  logic                        pf_trig;

  // ---------------------------------------------------------------------------------------------
  // X: acceptance and the array port
  // ---------------------------------------------------------------------------------------------
  logic                        force_free_q;
  logic        [          1:0] starve_q;
  logic                        x_accept;
  logic                        x_keep;
  logic                        x_valid;
  xop_kind_e                   x_kind;
  lsu_req_t                    x_req;

  logic                        m_store_q_w;  // a pipeline store in M
  logic                        w_store_q_w;  // a pipeline store in W

  // One store-buffer entry is kept for each store in M and W and for the one in X.
  assign lsu_req_ready_o = (sb_free_cnt > (SbCntW'(m_store_q_w) + SbCntW'(w_store_q_w)))
                           && !force_free_q;
  assign x_accept = lsu_req_valid_i && lsu_req_ready_o;
  assign x_keep = x_accept && !hart_flush_i[hidx(lsu_req_i.hart)];

  // Free array cycles: fill-buffer write, then replay, then prefetch probe.
  assign fw_gnt = fw_valid && !x_accept;
  assign rp_gnt = rp_valid && !x_accept && !fw_valid;
  assign pf_gnt = pf_valid && !x_accept && !fw_valid && !rp_valid;

  always_comb begin
    x_valid = x_keep || rp_gnt || pf_gnt;
    x_kind  = XOP_PIPE;
    x_req   = lsu_req_i;
    if (!x_accept) begin
      if (rp_gnt) begin
        x_kind = XOP_REPLAY;
        x_req  = rp_req;
      end else begin
        x_kind = XOP_PROBE;
        x_req = '0;
        x_req.hart = hart_id_t'(pf_idx) + 1'b1;
        x_req.op = LSU_LOAD;
        x_req.size = 2'd2;
        x_req.addr = {pf_line, {LineOffW{1'b0}}};
      end
    end
  end

  assign arr_rd = x_accept || rp_gnt || pf_gnt;
  assign arr_rd_addr = x_req.addr;

  // Starvation guard: an internal array user that lost to the pipeline for StarveLimit + 1
  // cycles takes the next cycle (lsu_req_ready_o low for one cycle).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      starve_q <= '0;
      force_free_q <= 1'b0;
    end else begin
      force_free_q <= 1'b0;
      if ((fw_valid || rp_valid) && x_accept) begin
        if (starve_q == 2'(StarveLimit)) begin
          force_free_q <= 1'b1;
          starve_q <= '0;
        end else begin
          starve_q <= starve_q + 1'b1;
        end
      end else if (!(fw_valid || rp_valid) || !x_accept) begin
        starve_q <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // TCM port: X-stage loads, a held ungranted X load, the store buffer and the parked slots
  // ---------------------------------------------------------------------------------------------
  // An X load that is not granted stays presented (held) until granted, its response discarded;
  // the load itself parks and replays. An internal requester that was not granted keeps the port
  // (lock). Internal requesters that lost to X loads StarveLimit + 1 times win over X.
  typedef enum logic [1:0] {
    TSRC_X    = 2'd0,
    TSRC_HOLD = 2'd1,
    TSRC_SB   = 2'd2,
    TSRC_PARK = 2'd3
  } tcm_src_e;

  logic           x_tcm_cand;
  logic           hold_q;
  tcm_req_t       hold_req_q;
  logic           lock_q;
  tcm_src_e       lock_src_q;
  logic     [1:0] tcm_starve_q;
  tcm_src_e       tsrc;
  logic           tvalid;
  tcm_req_t       x_tcm_req;
  logic           int_tcm;
  logic           x_tcm_gnt;

  // Speculative: the flush of the hart is not looked at (a TCM read has no side effect).
  assign x_tcm_cand = (x_accept || rp_gnt) && (x_req.op == LSU_LOAD)
                      && (x_req.addr[AddrW-1:TcmWindowBits+1] == '0);
  assign int_tcm = sb_tcm_valid || pk_tcm_valid;

  always_comb begin
    x_tcm_req = '0;
    x_tcm_req.master = TCM_MST_CMP;
    x_tcm_req.hart = x_req.hart;
    x_tcm_req.addr = x_req.addr;
    x_tcm_req.op = TCM_OP_READ;
    x_tcm_req.amo = AMO_SWAP;
    x_tcm_req.be = 8'hFF;
    x_tcm_req.tag = TcmTagXLoad;
  end

  always_comb begin
    tsrc   = TSRC_X;
    tvalid = 1'b0;
    if (hold_q) begin
      tsrc   = TSRC_HOLD;
      tvalid = 1'b1;
    end else if (lock_q) begin
      tsrc   = lock_src_q;
      tvalid = 1'b1;
    end else if (x_tcm_cand && !(int_tcm && (tcm_starve_q == 2'(StarveLimit)))) begin
      tsrc   = TSRC_X;
      tvalid = 1'b1;
    end else if (sb_tcm_valid) begin
      tsrc   = TSRC_SB;
      tvalid = 1'b1;
    end else if (pk_tcm_valid) begin
      tsrc   = TSRC_PARK;
      tvalid = 1'b1;
    end
  end

  always_comb begin
    case (tsrc)
      TSRC_HOLD: tcm_req_o = hold_req_q;
      TSRC_SB:   tcm_req_o = sb_tcm_req;
      TSRC_PARK: tcm_req_o = pk_tcm_req;
      default:   tcm_req_o = x_tcm_req;
    endcase
  end
  assign tcm_req_valid_o = tvalid;
  assign x_tcm_gnt = tvalid && (tsrc == TSRC_X) && tcm_req_ready_i;
  assign sb_tcm_gnt = tvalid && (tsrc == TSRC_SB) && tcm_req_ready_i;
  assign pk_tcm_gnt = tvalid && (tsrc == TSRC_PARK) && tcm_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
      lock_q <= 1'b0;
      lock_src_q <= TSRC_SB;
      tcm_starve_q <= '0;
    end else begin
      hold_q <= tvalid && !tcm_req_ready_i && ((tsrc == TSRC_X) || (tsrc == TSRC_HOLD));
      lock_q <= tvalid && !tcm_req_ready_i && ((tsrc == TSRC_SB) || (tsrc == TSRC_PARK));
      lock_src_q <= tsrc;
      if (int_tcm && tvalid && (tsrc == TSRC_X)) begin
        tcm_starve_q <= (tcm_starve_q == 2'(StarveLimit)) ? tcm_starve_q : tcm_starve_q + 1'b1;
      end else if (sb_tcm_gnt || pk_tcm_gnt || !int_tcm) begin
        tcm_starve_q <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (tvalid && (tsrc == TSRC_X)) begin
      hold_req_q <= x_tcm_req;
    end
  end

  // TCM responses: tag 7 is an X load (used in W only if it was granted in X), tag 1xxx a store
  // buffer entry, any other tag the slot of that hart.
  logic tcm_rsp_sb;
  logic tcm_rsp_pk;
  assign tcm_rsp_sb = tcm_rsp_valid_i && tcm_rsp_i.tag[TcmTagSbBit];
  assign tcm_rsp_pk = tcm_rsp_valid_i && !tcm_rsp_i.tag[TcmTagSbBit]
                      && (tcm_rsp_i.tag != TcmTagXLoad);

  // ---------------------------------------------------------------------------------------------
  // M stage
  // ---------------------------------------------------------------------------------------------
  logic                  m_valid_q;
  xop_kind_e             m_kind_q;
  lsu_req_t              m_req_q;
  logic                  m_tcm_gnt_q;
  logic      [HIdxW-1:0] m_hidx;
  logic                  m_drop;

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
    end
  end

  assign m_hidx = hidx(m_req_q.hart);
  assign m_drop = (m_kind_q == XOP_PIPE) && hart_flush_i[m_hidx];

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

  // W registers (declared here for the store hazard check in M)
  logic                   w_valid_q;
  xop_kind_e              w_kind_q;
  lsu_req_t               w_req_q;
  acc_class_e             w_cls_q;
  exc_cause_e             w_cause_q;
  logic                   w_fw_q;
  logic                   w_to_tcm_q;
  logic                   w_device_q;
  logic                   w_cacheable_q;
  data_src_e              w_src_q;
  logic       [CodeW-1:0] w_word_q;
  dword_t                 w_dword_q;
  logic                   w_fb_bad_q;
  logic                   w_sb_wait_q;
  logic                   w_way_q;
  logic                   w_tcm_gnt_q;

  // A store of the same hart in W (older, entering the store buffer at the end of this cycle)
  // that overlaps the load: the load waits and replays.
  logic                   m_w_store_hazard;
  logic                   m_is_load;
  logic                   m_sb_wait;
  data_src_e              m_src;

  assign m_is_load = (m_cls == CLS_CACHE) || (m_cls == CLS_TCM_LOAD);
  assign m_w_store_hazard = w_valid_q && (w_kind_q == XOP_PIPE) && (w_cls_q == CLS_STORE)
                            && (w_req_q.hart == m_req_q.hart)
                            && (w_req_q.addr[AddrW-1:3] == m_req_q.addr[AddrW-1:3])
                            && ((lane_be(
      w_req_q.addr[2:0], w_req_q.size
  ) & lane_be(
      m_req_q.addr[2:0], m_req_q.size
  )) != 8'h00);
  assign m_sb_wait = m_is_load && (m_w_store_hazard || (sb_ld_overlap && !sb_ld_fwd));

  always_comb begin
    m_src = SRC_NONE;
    if (m_is_load && !m_sb_wait) begin
      if (sb_ld_fwd) begin
        m_src = SRC_SB;
      end else if (m_cls == CLS_TCM_LOAD) begin
        m_src = m_tcm_gnt_q ? SRC_TCM : SRC_NONE;
      end else if (arr_hit) begin
        m_src = SRC_CACHE;
      end else if (fb_hit) begin
        m_src = SRC_FB;
      end
    end
  end

  logic m_to_w;
  assign m_to_w = m_valid_q && !m_drop;
  assign m_store_q_w = m_valid_q && (m_kind_q == XOP_PIPE) && (m_req_q.op == LSU_STORE);
  assign w_store_q_w = w_valid_q && (w_kind_q == XOP_PIPE) && (w_req_q.op == LSU_STORE);

  logic sb_ack_prev_q;  // a store-buffer acknowledge in the previous cycle

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
      sb_ack_prev_q <= 1'b0;
    end else begin
      w_valid_q <= m_to_w;
      sb_ack_prev_q <= sb_ack_any;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m_to_w) begin
      w_kind_q <= m_kind_q;
      w_req_q <= m_req_q;
      w_cls_q <= m_cls;
      w_cause_q <= m_cause;
      w_fw_q <= m_fw;
      w_to_tcm_q <= m_to_tcm;
      w_device_q <= m_device;
      w_cacheable_q <= m_cacheable;
      w_src_q <= m_src;
      w_word_q <= arr_word;
      w_dword_q <= (m_src == SRC_SB) ? sb_ld_fwd_data : fb_data;
      w_fb_bad_q <= fb_bad;
      w_sb_wait_q <= m_sb_wait;
      w_way_q <= arr_way;
      w_tcm_gnt_q <= m_tcm_gnt_q;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // W stage: data correction, alignment and status
  // ---------------------------------------------------------------------------------------------
  word_t                  dec_data;
  logic       [      6:0] dec_syndrome;
  logic                   dec_single;
  logic                   dec_double;
  logic                   w_cache_src;
  dword_t                 w_data64;
  word_t                  w_rdata;
  logic       [HIdxW-1:0] w_hidx;
  line_addr_t             w_line;
  logic                   w_tcm_bad;
  logic                   w_commit;

  idscp_secded_39_32_dec u_dec (
      .code_i      (w_word_q),
      .data_o      (dec_data),
      .syndrome_o  (dec_syndrome),
      .single_err_o(dec_single),
      .double_err_o(dec_double)
  );

  assign w_hidx = hidx(w_req_q.hart);
  assign w_line = w_req_q.addr[AddrW-1:LineOffW];
  assign w_cache_src = w_valid_q && (w_src_q == SRC_CACHE);
  assign w_tcm_bad = tcm_rsp_i.poison || tcm_rsp_i.error;
  assign w_commit = lsu_commit_valid_i && lsu_commit_i.commit;

  always_comb begin
    case (w_src_q)
      SRC_CACHE: w_data64 = {dec_data, dec_data};
      SRC_TCM:   w_data64 = tcm_rsp_i.rdata;
      default:   w_data64 = w_dword_q;
    endcase
  end
  assign w_rdata = load_align(w_data64, w_req_q.addr[2:0], w_req_q.size, w_req_q.is_unsigned);

  // Beat of the matched MSHR arriving in this very cycle: the slot would miss its broadcast.
  logic w_beat_now;
  assign w_beat_now = beat_valid && (beat_mshr == ms_w_match_idx)
                      && ((beat_dword == w_req_q.addr[4:3]) || beat_abort);

  lsu_status_e                w_status;
  slot_state_e                w_state;
  slot_port_e                 w_port;
  logic        [MshrIdxW-1:0] w_mshr;
  logic                       w_fault;
  exc_cause_e                 w_fault_cause;
  logic                       w_alloc;

  always_comb begin
    w_status = LSU_PARKED;
    w_state = SLOT_REPLAY;
    w_port = PORT_TCM;
    w_mshr = ms_w_match_idx;
    w_fault = 1'b0;
    w_fault_cause = w_cause_q;
    w_alloc = 1'b0;
    case (w_cls_q)
      CLS_FAULT: begin
        w_status = LSU_FAULT;
        w_fault  = 1'b1;
      end
      CLS_CACHE, CLS_TCM_LOAD: begin
        if (w_sb_wait_q) begin
          // An acknowledge since the M-stage lookup may have been the awaited one: replay.
          w_state = (sb_ack_any || sb_ack_prev_q) ? SLOT_REPLAY : SLOT_WAIT_SB;
        end else if (w_src_q == SRC_SB) begin
          w_status = LSU_DONE;
        end else if (w_src_q == SRC_CACHE) begin
          // A double-bit error invalidates the line and replays the load as a miss.
          w_status = dec_double ? LSU_PARKED : LSU_DONE;
          w_state  = SLOT_REPLAY;
        end else if (w_src_q == SRC_FB) begin
          w_status = w_fb_bad_q ? LSU_FAULT : LSU_DONE;
          w_fault  = w_fb_bad_q;
        end else if (w_src_q == SRC_TCM) begin
          w_status = w_tcm_bad ? LSU_FAULT : LSU_DONE;
          w_fault  = w_tcm_bad;
        end else if (w_cls_q == CLS_TCM_LOAD) begin
          w_state = SLOT_REPLAY;  // TCM port not granted in X
        end else if (ms_w_match) begin
          w_state = (ms_w_beat_ready || w_beat_now) ? SLOT_REPLAY : SLOT_WAIT_FILL;
        end else if (ms_free) begin
          w_state = SLOT_WAIT_FILL;
          w_mshr  = ms_free_idx;
          w_alloc = (w_kind_q != XOP_PROBE);
        end else begin
          w_state = SLOT_NEED_MSHR;
        end
      end
      CLS_STORE: begin
        w_status = LSU_DONE;
      end
      CLS_RB: begin
        w_state = SLOT_ISSUE;
        w_port  = PORT_RB;
      end
      CLS_FP: begin
        w_state = SLOT_ISSUE;
        w_port  = PORT_FP;
      end
      CLS_UNC_LOAD: begin
        w_state = SLOT_ISSUE;
        w_port  = PORT_UNC;
      end
      CLS_ATOMIC: begin
        w_state = SLOT_ISSUE;
        w_port  = PORT_TCM;
      end
      CLS_FENCE: begin
        w_status = sb_hart_busy[w_hidx] ? LSU_PARKED : LSU_DONE;
        w_state  = SLOT_FENCE;
      end
      default: begin
        w_state = SLOT_FENCE_I;
      end
    endcase
    if (w_fault && (w_cls_q != CLS_FAULT)) begin
      w_fault_cause = EXC_LOAD_ACCESS;
    end
  end

  // Pipeline response
  assign lsu_rsp_valid_o = w_valid_q && (w_kind_q == XOP_PIPE);
  always_comb begin
    lsu_rsp_o = '0;
    lsu_rsp_o.hart = w_req_q.hart;
    lsu_rsp_o.status = w_status;
    lsu_rsp_o.rdata = (w_status == LSU_DONE) ? w_rdata : '0;
    lsu_rsp_o.cause = w_fault_cause;
  end

  // Slot write: a committed PARKED pipeline request, or every replay result.
  logic w_pipe_park;
  logic w_replay;
  assign w_pipe_park = lsu_rsp_valid_o && w_commit && (w_status == LSU_PARKED);
  assign w_replay = w_valid_q && (w_kind_q == XOP_REPLAY);
  assign pk_wr_valid = w_pipe_park || w_replay;
  assign pk_wr_state = (w_status == LSU_PARKED) ? w_state : SLOT_DONE;
  assign pk_wr_port = w_port;
  assign pk_wr_mshr = w_mshr;
  assign pk_wr_rdata = w_rdata;
  assign pk_wr_fault = (w_status == LSU_FAULT);
  assign pk_wr_cause = w_fault_cause;

  // MSHR allocation: demand misses (committed or not: the fill is harmless) and prefetch probes
  // that find neither the line nor a fill and leave one MSHR free for demand misses.
  logic w_probe_alloc;
  assign w_probe_alloc = w_valid_q && (w_kind_q == XOP_PROBE) && (w_cls_q == CLS_CACHE)
                         && !w_sb_wait_q && (w_src_q == SRC_NONE) && !ms_w_match && ms_free2;
  assign ms_alloc = (w_valid_q && w_alloc) || w_probe_alloc;
  assign ms_alloc_line = w_line;

  // Prefetch trigger: demand cacheable loads that allocate, or touch the last prefetched line.
  assign pf_trig = w_valid_q && (w_kind_q != XOP_PROBE) && (w_cls_q == CLS_CACHE);

  // Double-bit data error: invalidate the line's way.
  assign inv_way_valid = w_cache_src && dec_double;

  // ---------------------------------------------------------------------------------------------
  // Sub-units
  // ---------------------------------------------------------------------------------------------
  idscp_dc_array #(
      .Cfg(Cfg)
  ) u_array (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rd_valid_i     (arr_rd),
      .rd_addr_i      (arr_rd_addr),
      .wr_valid_i     (fw_gnt),
      .wr_line_i      (fw_line),
      .wr_data_i      (fw_data),
      .m_hit_o        (arr_hit),
      .m_way_o        (arr_way),
      .m_word_o       (arr_word),
      .m_tag_err_o    (arr_tag_err),
      .inv_all_i      (dc_invalidate_i),
      .inv_set_valid_i(sb_ack_cacheable),
      .inv_set_line_i (sb_ack_line),
      .inv_way_valid_i(inv_way_valid),
      .inv_way_line_i (w_line),
      .inv_way_i      (w_way_q)
  );

  idscp_dc_mshr #(
      .Cfg(Cfg)
  ) u_mshr (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .m_line_i        (m_req_q.addr[AddrW-1:LineOffW]),
      .m_dword_i       (m_req_q.addr[4:3]),
      .m_fb_hit_o      (fb_hit),
      .m_fb_bad_o      (fb_bad),
      .m_fb_data_o     (fb_data),
      .w_line_i        (w_line),
      .w_dword_i       (w_req_q.addr[4:3]),
      .w_match_o       (ms_w_match),
      .w_match_idx_o   (ms_w_match_idx),
      .w_beat_ready_o  (ms_w_beat_ready),
      .free_o          (ms_free),
      .free2_o         (ms_free2),
      .free_idx_o      (ms_free_idx),
      .alloc_i         (ms_alloc),
      .alloc_line_i    (ms_alloc_line),
      .alloc_dword_i   (w_req_q.addr[4:3]),
      .alloc_hart_i    (w_req_q.hart),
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
      .stale_valid_i   (sb_ack_cacheable),
      .stale_line_i    (sb_ack_line),
      .inv_all_i       (dc_invalidate_i),
      .poison_o        (poison_evt),
      .poison_addr_o   (poison_addr),
      .poison_hart_o   (poison_hart)
  );

  idscp_dc_sb #(
      .Cfg(Cfg)
  ) u_sb (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .st_valid_i         (lsu_rsp_valid_o && w_commit && (w_cls_q == CLS_STORE)),
      .st_hart_i          (w_req_q.hart),
      .st_epoch_i         (epoch_i[w_hidx]),
      .st_addr_i          (w_req_q.addr),
      .st_size_i          (w_req_q.size),
      .st_wdata_i         (w_req_q.wdata),
      .st_to_tcm_i        (w_to_tcm_q),
      .st_device_i        (w_device_q),
      .st_cacheable_i     (w_cacheable_q),
      .ld_hart_i          (m_req_q.hart),
      .ld_addr_i          (m_req_q.addr),
      .ld_size_i          (m_req_q.size),
      .ld_overlap_o       (sb_ld_overlap),
      .ld_fwd_o           (sb_ld_fwd),
      .ld_fwd_data_o      (sb_ld_fwd_data),
      .free_cnt_o         (sb_free_cnt),
      .hart_busy_o        (sb_hart_busy),
      .sb_req_valid_o     (sb_req_valid_o),
      .sb_req_ready_i     (sb_req_ready_i),
      .sb_req_o           (sb_req_o),
      .sb_rsp_valid_i     (sb_rsp_valid_i),
      .sb_rsp_i           (sb_rsp_i),
      .tcm_valid_o        (sb_tcm_valid),
      .tcm_req_o          (sb_tcm_req),
      .tcm_gnt_i          (sb_tcm_gnt),
      .tcm_rsp_valid_i    (tcm_rsp_sb),
      .tcm_rsp_i          (tcm_rsp_i),
      .ack_any_o          (sb_ack_any),
      .ack_mem_cacheable_o(sb_ack_cacheable),
      .ack_line_o         (sb_ack_line),
      .wr_err_o           (sb_wr_err),
      .wr_err_hart_o      (sb_wr_err_hart),
      .wr_err_epoch_o     (sb_wr_err_epoch)
  );

  idscp_dc_park #(
      .Cfg(Cfg)
  ) u_park (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .wr_valid_i          (pk_wr_valid),
      .wr_idx_i            (w_hidx),
      .wr_state_i          (pk_wr_state),
      .wr_port_i           (pk_wr_port),
      .wr_req_i            (w_req_q),
      .wr_mshr_i           (pk_wr_mshr),
      .wr_rdata_i          (pk_wr_rdata),
      .wr_fault_i          (pk_wr_fault),
      .wr_cause_i          (pk_wr_cause),
      .epoch_i             (epoch_i),
      .slot_idle_o         (slot_idle),
      .outstanding_o       (slot_outst),
      .sb_hart_busy_i      (sb_hart_busy),
      .sb_ack_i            (sb_ack_any),
      .mshr_free_i         (ms_free),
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

  idscp_dc_prefetch #(
      .Cfg(Cfg)
  ) u_prefetch (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .enable_i    (prefetch_enable_i && dc_enable_i),
      .trig_valid_i(pf_trig),
      .trig_idx_i  (w_hidx),
      .trig_line_i (w_line),
      .trig_alloc_i(w_alloc),
      .pf_valid_o  (pf_valid),
      .pf_idx_o    (pf_idx),
      .pf_line_o   (pf_line),
      .pf_gnt_i    (pf_gnt),
      .res_valid_i (w_valid_q && (w_kind_q == XOP_PROBE)),
      .res_idx_i   (w_hidx),
      .res_line_i  (w_line)
  );

  // ---------------------------------------------------------------------------------------------
  // Errors, interrupts, idle
  // ---------------------------------------------------------------------------------------------
  logic     [3:0]       ev_valid;
  hart_id_t [3:0]       ev_hart;
  addr_t    [3:0]       ev_addr;
  logic     [3:0][15:0] ev_syn;

  // Kinds: 0 double-bit, 1 poisoned fill, 2 tag parity, 3 single-bit.
  assign ev_valid[0] = w_cache_src && dec_double;
  assign ev_valid[1] = poison_evt;
  assign ev_valid[2] = m_valid_q && arr_tag_err;
  assign ev_valid[3] = w_cache_src && dec_single;
  assign ev_hart = {w_req_q.hart, m_req_q.hart, poison_hart, w_req_q.hart};
  assign ev_addr = {w_req_q.addr, m_req_q.addr, poison_addr, w_req_q.addr};
  assign ev_syn = {{9'h0, dec_syndrome}, 16'h0, 16'h0, {9'h0, dec_syndrome}};

  idscp_dc_errlog u_errlog (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ev_valid_i   (ev_valid),
      .ev_hart_i    (ev_hart),
      .ev_addr_i    (ev_addr),
      .ev_syndrome_i(ev_syn),
      .err_o        (err_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fw_err_o <= '0;
      bus_err_irq_o <= '0;
    end else begin
      fw_err_o <= '0;
      if (lsu_rsp_valid_o && w_commit && w_fw_q) begin
        fw_err_o.valid <= 1'b1;
        fw_err_o.src   <= ERR_SRC_FIREWALL;
        fw_err_o.sev   <= SEV_UNCORRECTED;
        fw_err_o.hart  <= w_req_q.hart;
        fw_err_o.addr  <= w_req_q.addr;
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
    assign m_mine = m_valid_q && (m_kind_q == XOP_PIPE) && (m_hidx == HIdxW'(h));
    assign w_mine = w_valid_q && (w_kind_q == XOP_PIPE) && (w_hidx == HIdxW'(h));
    assign idle_o[h] = slot_idle[h] && !slot_outst[h] && !sb_hart_busy[h] && !m_mine && !w_mine;
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  `IDSCP_ASSERT(a_commit_with_rsp, lsu_commit_valid_i == lsu_rsp_valid_o, clk_i, rst_ni)
  `IDSCP_ASSERT(a_commit_hart, lsu_commit_valid_i |-> (lsu_commit_i.hart == lsu_rsp_o.hart), clk_i,
                rst_ni)
  `IDSCP_ASSERT(a_req_hart,
                lsu_req_valid_i |-> ((lsu_req_i.hart != '0) && (lsu_req_i.hart <= hart_id_t'(N))),
                clk_i, rst_ni)
  `IDSCP_ASSERT(a_park_one_per_hart, w_pipe_park |-> slot_idle[w_hidx], clk_i, rst_ni)
  `IDSCP_ASSERT(a_tcm_rsp_xload,
                (w_valid_q && w_tcm_gnt_q) |-> (tcm_rsp_valid_i && (tcm_rsp_i.tag == TcmTagXLoad)),
                clk_i, rst_ni)
  // The pipeline traps misaligned accesses in X and never sends them.
  logic req_aligned;
  assign req_aligned = ({1'b0, lsu_req_i.addr[1:0]} & ((3'b001 << lsu_req_i.size) - 3'b001))
                       == 3'b000;
  `IDSCP_ASSERT(a_req_aligned, lsu_req_valid_i |-> req_aligned, clk_i, rst_ni)
  `IDSCP_ASSERT_HANDSHAKE(a_tcm_hs, tcm_req_valid_o, tcm_req_ready_i, tcm_req_o, clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(a_rsp_valid_known, lsu_rsp_valid_o, clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(a_ready_known, lsu_req_ready_o, clk_i, rst_ni)

endmodule
