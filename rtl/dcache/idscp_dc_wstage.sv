// idscp_dc_wstage: stage W of the load-store unit: status, response, completion bookkeeping.
// Function: holds the W register of the request (from M), corrects the cache word (SECDED),
// selects the load data source (cache, fill buffer, store buffer, or the fill beat of the load's
// doubleword arriving in W), aligns it and answers lsu_rsp (DONE, PARKED, FAULT). A TCM load
// with a response slot (the pipeline has nothing behind it) whose request the TCM accepted in M
// answers rsp_next_o: its data follows in the next cycle (the caller answers it); any other TCM
// load parks: issued from X it waits for its TCM response, else it replays. A context-queue pop
// whose word was read from the queue's peek in M answers DONE and pops the queue when
// committed. On lsu_commit it writes the hart's parked slot, enters stores into the store
// buffer, and decides the MSHR allocation: a demand miss (committed or not) or, through the
// prefetcher, the next line of a cacheable demand load or the prefetcher's pending prefetch (with
// its own hart). Replays write their slot whatever the commit (they are already committed).
// Lookups of the store update never reach W.
// Write-back: a line of a write-back segment that an exclusive sequence keeps out of the cache
// (xl_hold_i) is not allocated: its load miss parks for the uncached port (read after commit and
// the hart's stores, not cached), its store is not write-allocated (its update misses and goes to
// memory as a partial line write), and it is not prefetched (xl_hold_pf_i, xl_hold_pend_i).
// Latency: lsu_rsp in the cycle after M; every output is combinational from the W register, the
// unit's flops and lsu_commit (the commit only drives enables of flops in other modules).
`include "idscp_assert.svh"

module idscp_dc_wstage #(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain,
    localparam int unsigned N = Cfg.num_cmp_harts,
    localparam int unsigned HIdxW = (N > 1) ? $clog2(N) : 1,
    localparam int unsigned MshrIdxW = (Cfg.mshrs > 1) ? $clog2(Cfg.mshrs) : 1
) (
    // Clock and reset
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    // M -> W register input
    input  logic                                                  m_to_w_i,
    input  idscp_dc_pkg::xop_kind_e                               m_kind_i,
    input  idscp_cmp_pkg::lsu_req_t                               m_req_i,
    input  idscp_dc_pkg::acc_class_e                              m_cls_i,
    input  idscp_riscv_pkg::exc_cause_e                           m_cause_i,
    input  logic                                                  m_fw_i,
    input  logic                                                  m_to_tcm_i,
    input  logic                                                  m_device_i,
    input  logic                                                  m_cacheable_i,
    input  idscp_dc_pkg::data_src_e                               m_src_i,
    input  logic                        [idscp_dc_pkg::CodeW-1:0] m_word_i,
    input  idscp_pkg::dword_t                                     m_dword_i,
    input  logic                                                  m_fb_bad_i,
    input  logic                                                  m_sb_wait_i,
    input  logic                                                  m_way_i,
    input  logic                                                  m_tcm_gnt_i,
    input  logic                                                  m_tcm_acc_i,
    input  logic                                                  m_slot_i,
    input  logic                                                  m_next_free_i,
    input  logic                                                  m_far_i,
    // Write-back (Cfg.wb_dcache): store of a write-back segment (and its miss), dirty tag error
    input  logic                                                  m_wb_i,
    input  logic                                                  m_wb_miss_i,
    input  logic                                                  m_terr_i,
    // W register view (M-stage hazard check, idle, store commit)
    output logic                                                  w_valid_o,
    output idscp_dc_pkg::xop_kind_e                               w_kind_o,
    output idscp_cmp_pkg::lsu_req_t                               w_req_o,
    output idscp_dc_pkg::acc_class_e                              w_cls_o,
    output logic                        [              HIdxW-1:0] w_hidx_o,
    output idscp_dc_pkg::line_addr_t                              w_line_o,
    output idscp_dc_pkg::line_addr_t                              w_next_line_o,
    // Pipeline response and commit
    output logic                                                  lsu_rsp_valid_o,
    output idscp_cmp_pkg::lsu_rsp_t                               lsu_rsp_o,
    output logic                                                  rsp_next_o,
    input  logic                                                  lsu_commit_valid_i,
    input  idscp_cmp_pkg::lsu_commit_t                            lsu_commit_i,
    // Store buffer: committed store, acknowledge events, busy harts
    output logic                                                  st_valid_o,
    output logic                                                  st_to_tcm_o,
    output logic                                                  st_device_o,
    output logic                                                  st_cacheable_o,
    output logic                                                  st_wb_o,
    input  logic                                                  sb_ack_i,
    input  logic                        [                  N-1:0] sb_hart_busy_i,
    // The hart's context-queue pops park (the leading hart of a redundant-thread pair while its
    // busy flag is high): they are performed after commit on the fast-page bus
    input  logic                        [                  N-1:0] rtm_pop_hold_i,
    // MSHRs: match, free entry, fill beats, allocation
    input  logic                                                  ms_match_i,
    input  logic                        [           MshrIdxW-1:0] ms_match_idx_i,
    input  logic                                                  ms_beat_ready_i,
    input  logic                                                  ms_beat_next_i,
    input  logic                                                  ms_free_i,
    input  logic                        [           MshrIdxW-1:0] ms_free_idx_i,
    input  logic                        [                  N-1:0] ms_far_ok_i,
    input  logic                                                  ms_next_match_i,
    input  logic                                                  ms_waiting_i,
    input  logic                                                  beat_valid_i,
    input  logic                        [           MshrIdxW-1:0] beat_mshr_i,
    input  idscp_dc_pkg::dword_sel_t                              beat_dword_i,
    input  idscp_pkg::dword_t                                     beat_data_i,
    input  logic                                                  beat_bad_i,
    input  logic                                                  beat_abort_i,
    output logic                                                  ms_alloc_o,
    output idscp_dc_pkg::line_addr_t                              ms_alloc_line_o,
    output idscp_dc_pkg::dword_sel_t                              ms_alloc_dword_o,
    output logic                        [              HIdxW-1:0] ms_alloc_hidx_o,
    input  logic                                                  prefetch_enable_i,
    // Write-back: the eviction buffer holds the W line, the prefetch target or the pending
    // prefetch's line (pend_line_o), an eviction of the W line's set is pending; wake-up of a
    // load that waits for them
    input  logic                                                  evb_hold_i,
    input  logic                                                  evb_hold_pf_i,
    input  logic                                                  evb_hold_pend_i,
    output idscp_dc_pkg::line_addr_t                              pend_line_o,
    input  logic                                                  ev_block_i,
    input  logic                                                  wb_wake_i,
    // Write-back: the W line, the prefetch target or the pending prefetch's line is kept out of
    // the cache by an exclusive sequence
    input  logic                                                  xl_hold_i,
    input  logic                                                  xl_hold_pf_i,
    input  logic                                                  xl_hold_pend_i,
    // Parked slot write
    output logic                                                  pk_wr_valid_o,
    output idscp_dc_pkg::slot_state_e                             pk_wr_state_o,
    output idscp_dc_pkg::slot_port_e                              pk_wr_port_o,
    output logic                        [           MshrIdxW-1:0] pk_wr_mshr_o,
    output idscp_pkg::word_t                                      pk_wr_rdata_o,
    output logic                                                  pk_wr_fault_o,
    output idscp_riscv_pkg::exc_cause_e                           pk_wr_cause_o,
    output logic                                                  pipe_park_o,
    // Cache data errors, firewall fault committed
    output logic                                                  cache_word_o,
    output logic                                                  dec_single_o,
    output logic                        [                    6:0] dec_syndrome_o,
    output logic                                                  inv_way_valid_o,
    output logic                                                  w_way_o,
    output logic                                                  fw_commit_o,
    // Context queue: a pop answered from the peek is in W; its commit pops the queue
    output logic                                                  w_pop_hit_o,
    output logic                                                  ctq_pop_valid_o,
    output idscp_pkg::hart_id_t                                   ctq_pop_hart_o,
    // Performance-monitor taps of hart w_hidx_o: a committed cacheable load, and its miss
    output logic                                                  hpm_access_o,
    output logic                                                  hpm_miss_o
);

  import idscp_pkg::*;
  import idscp_dc_pkg::*;
  import idscp_cmp_pkg::*;
  import idscp_riscv_pkg::*;

  `IDSCP_STATIC_ASSERT(g_cfg_check, idscp_cfg_pkg::cfg_check(Cfg), "idscp_dc_wstage: bad Cfg")

  // ---------------------------------------------------------------------------------------------
  // W register
  // ---------------------------------------------------------------------------------------------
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
  logic                   w_tcm_acc_q;
  logic                   w_slot_q;
  logic                   w_next_free_q;
  logic                   w_far_q;
  logic                   w_wb_q;
  logic                   w_wb_miss_q;
  logic                   w_terr_q;
  logic                   sb_ack_prev_q;  // a store-buffer acknowledge in the previous cycle
  logic                   wake_prev_q;  // a write-back wake-up in the previous cycle

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
      sb_ack_prev_q <= 1'b0;
      wake_prev_q <= 1'b0;
    end else begin
      w_valid_q <= m_to_w_i;
      sb_ack_prev_q <= sb_ack_i;
      wake_prev_q <= Cfg.wb_dcache && wb_wake_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m_to_w_i) begin
      w_kind_q <= m_kind_i;
      w_req_q <= m_req_i;
      w_cls_q <= m_cls_i;
      w_cause_q <= m_cause_i;
      w_fw_q <= m_fw_i;
      w_to_tcm_q <= m_to_tcm_i;
      w_device_q <= m_device_i;
      w_cacheable_q <= m_cacheable_i;
      w_src_q <= m_src_i;
      w_word_q <= m_word_i;
      w_dword_q <= m_dword_i;
      w_fb_bad_q <= m_fb_bad_i;
      w_sb_wait_q <= m_sb_wait_i;
      w_way_q <= m_way_i;
      w_tcm_gnt_q <= m_tcm_gnt_i;
      w_tcm_acc_q <= m_tcm_acc_i;
      w_slot_q <= m_slot_i;
      w_next_free_q <= m_next_free_i;
      w_far_q <= m_far_i;
      w_wb_q <= Cfg.wb_dcache && m_wb_i;
      w_wb_miss_q <= Cfg.wb_dcache && m_wb_miss_i;
      w_terr_q <= Cfg.wb_dcache && m_terr_i;
    end
  end

  // Write-back: a miss must not allocate while the eviction buffer holds its line (memory is
  // not yet written) or while a dirty way of its set waits for its write-back after a tag word
  // error (that way may hold the line); it waits for the next eviction buffer free or line
  // operation done.
  logic wb_block;
  logic wb_wake;
  logic xl_block;  // the line is kept out of the cache: not allocated
  assign wb_block = Cfg.wb_dcache && (evb_hold_i || ev_block_i || w_terr_q);
  assign wb_wake  = Cfg.wb_dcache && (wb_wake_i || wake_prev_q);
  assign xl_block = Cfg.wb_dcache && w_wb_q && xl_hold_i;

  logic       [HIdxW-1:0] w_hidx;
  logic                   w_pop_peek;
  line_addr_t             w_line;

  assign w_hidx = HIdxW'(w_req_q.hart - 1'b1);
  assign w_pop_peek = (w_src_q == SRC_CTQ) && !rtm_pop_hold_i[w_hidx];
  assign w_line = w_req_q.addr[AddrW-1:LineOffW];
  assign w_valid_o = w_valid_q;
  assign w_kind_o = w_kind_q;
  assign w_req_o = w_req_q;
  assign w_cls_o = w_cls_q;
  assign w_hidx_o = w_hidx;
  assign w_line_o = w_line;
  // Line checked for the prefetcher in X (line + 1, or line + 5 when far).
  assign w_next_line_o = w_line + (w_far_q ? LineAddrW'(PfFar) : LineAddrW'(PfNear));
  assign w_way_o = w_way_q;

  // ---------------------------------------------------------------------------------------------
  // Data correction and alignment
  // ---------------------------------------------------------------------------------------------
  word_t  dec_data;
  logic   dec_double;
  logic   w_cache_src;
  dword_t w_data64;
  word_t  w_rdata;
  logic   w_commit;

  idscp_secded_39_32_dec u_dec (
      .code_i      (w_word_q),
      .data_o      (dec_data),
      .syndrome_o  (dec_syndrome_o),
      .single_err_o(dec_single_o),
      .double_err_o(dec_double)
  );

  assign w_cache_src = w_valid_q && (w_src_q == SRC_CACHE);
  assign cache_word_o = w_cache_src;
  assign w_commit = lsu_commit_valid_i && lsu_commit_i.commit;

  // Beat of the matched MSHR arriving in this very cycle: a load whose doubleword it carries
  // completes with it, as a fill-buffer hit on an arriving beat does in M (the load reached M
  // one cycle before its beat); any other (the end of a shortened completion) replays the load,
  // whose slot would miss the broadcast. A line in the line-write register is complete (beat
  // ready), so the match index is an entry's. Timing: whether the W doubleword is the matched
  // entry's next beat comes from flops (w_beat_cand); the fill response adds only its valid, its
  // tag compared with the match index, and the bad flag. Its data is aligned beside the W
  // register's, and the completion selects between the two aligned words.
  logic  w_beat_cand;
  logic  w_beat_now;
  logic  w_beat_hit;
  word_t w_rdata_reg;
  word_t w_rdata_beat;
  assign w_beat_cand = (w_cls_q == CLS_CACHE) && !w_sb_wait_q && (w_src_q == SRC_NONE)
                       && ms_match_i && !ms_beat_ready_i && ms_beat_next_i;
  assign w_beat_now = beat_valid_i && (beat_mshr_i == ms_match_idx_i)
                      && (ms_beat_next_i || beat_abort_i);
  assign w_beat_hit = w_beat_cand && beat_valid_i && (beat_mshr_i == ms_match_idx_i);

  always_comb begin
    case (w_src_q)
      SRC_CACHE: w_data64 = {dec_data, dec_data};
      default:   w_data64 = w_dword_q;
    endcase
  end
  assign w_rdata_reg = load_align(w_data64, w_req_q.addr[2:0], w_req_q.size, w_req_q.is_unsigned);
  assign w_rdata_beat = load_align(
      beat_data_i, w_req_q.addr[2:0], w_req_q.size, w_req_q.is_unsigned
  );
  assign w_rdata = w_beat_hit ? w_rdata_beat : w_rdata_reg;

  // ---------------------------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------------------------

  // TCM load answered in the next cycle: accepted by the TCM in M (its data arrives exactly two
  // cycles later), with the pipeline's response slot, not forwarded and not waiting.
  logic w_next;
  assign w_next = w_valid_q && (w_kind_q == XOP_PIPE) && (w_cls_q == CLS_TCM_LOAD) && w_slot_q
                  && w_tcm_acc_q && !w_sb_wait_q && (w_src_q == SRC_NONE);
  assign rsp_next_o = w_next;

  lsu_status_e                w_status;
  slot_state_e                w_state;
  slot_port_e                 w_port;
  logic        [MshrIdxW-1:0] w_mshr;
  logic                       w_alloc;

  always_comb begin
    w_status = LSU_PARKED;
    w_state  = SLOT_REPLAY;
    w_port   = PORT_TCM;
    w_mshr   = ms_match_idx_i;
    w_alloc  = 1'b0;
    case (w_cls_q)
      CLS_FAULT: begin
        w_status = LSU_FAULT;
      end
      CLS_CACHE, CLS_TCM_LOAD: begin
        if (w_sb_wait_q) begin
          // An acknowledge since the M-stage lookup may have been the awaited one: replay.
          w_state = (sb_ack_i || sb_ack_prev_q) ? SLOT_REPLAY : SLOT_WAIT_SB;
        end else if (w_src_q == SRC_SB) begin
          w_status = LSU_DONE;
        end else if (w_src_q == SRC_CACHE) begin
          // A double-bit error invalidates the line and replays the load as a miss.
          w_status = dec_double ? LSU_PARKED : LSU_DONE;
          w_state  = SLOT_REPLAY;
        end else if (w_src_q == SRC_FB) begin
          w_status = w_fb_bad_q ? LSU_FAULT : LSU_DONE;
        end else if (w_cls_q == CLS_TCM_LOAD) begin
          // Issued from X: its response (two cycles after the TCM accepts it, at the earliest
          // in the next cycle) completes the slot; not issued: it replays.
          w_state = w_tcm_gnt_q ? SLOT_WAIT_TCM : SLOT_REPLAY;
        end else if (ms_match_i) begin
          w_state = (ms_beat_ready_i || w_beat_now) ? SLOT_REPLAY : SLOT_WAIT_FILL;
        end else if (wb_block) begin
          w_state = (wb_wake || sb_ack_i || sb_ack_prev_q) ? SLOT_REPLAY : SLOT_WAIT_SB;
        end else if (xl_block) begin
          // Kept out of the cache by an exclusive sequence: read memory without allocating.
          w_state = SLOT_ISSUE;
          w_port  = PORT_UNC;
        end else if (ms_free_i) begin
          w_state = SLOT_WAIT_FILL;
          w_mshr  = ms_free_idx_i;
          w_alloc = 1'b1;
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
        // A context-queue pop with its word available answers like a cache hit; any other
        // fast-page access parks and takes the fast-page bus after commit.
        w_status = w_pop_peek ? LSU_DONE : LSU_PARKED;
        w_state  = SLOT_ISSUE;
        w_port   = PORT_FP;
      end
      CLS_UNC_LOAD: begin
        w_port = PORT_UNC;
        if (w_sb_wait_q) begin
          w_state = (sb_ack_i || sb_ack_prev_q) ? SLOT_REPLAY : SLOT_WAIT_SB;
        end else begin
          w_state = SLOT_ISSUE;
        end
      end
      CLS_ATOMIC: begin
        w_state = SLOT_ISSUE;
        w_port  = PORT_TCM;
      end
      CLS_FENCE: begin
        w_status = sb_hart_busy_i[w_hidx] ? LSU_PARKED : LSU_DONE;
        w_state  = SLOT_FENCE;
      end
      default: begin
        w_state = SLOT_FENCE_I;
      end
    endcase
    // A miss completed by the beat arriving in W (only the branch of a matched miss above leads
    // here: its status was PARKED, and it allocates nothing).
    if (w_beat_hit) begin
      w_status = beat_bad_i ? LSU_FAULT : LSU_DONE;
    end
    // AXI exclusive accesses on the uncached port: an LR or AMO first invalidates its line, an
    // SC starts with its reservation check (outside the case: no logic without AXI exclusives).
    if (Cfg.axi_exclusive && (w_cls_q == CLS_EXCL)) begin
      w_status = LSU_PARKED;
      w_state  = (w_req_q.op == LSU_SC) ? SLOT_ISSUE : SLOT_XINV;
      w_port   = PORT_UNC;
    end
    // Cache-block operations (Cfg.wb_dcache) always park: on a cacheable line the line operation
    // after the hart's stores; without effect, a FENCE's wait for them (and for the eviction
    // buffer entries held when it parks).
    if (Cfg.wb_dcache && (w_cls_q == CLS_CBO)) begin
      w_status = LSU_PARKED;
      w_state  = SLOT_CBO;
    end
    if (Cfg.wb_dcache && (w_cls_q == CLS_CBO_NOP)) begin
      w_status = LSU_PARKED;
      w_state  = SLOT_FENCE;
    end
  end

  // A fault of a load class (fill buffer or TCM poison) is a load access fault.
  exc_cause_e w_fault_cause;
  assign w_fault_cause = ((w_status == LSU_FAULT) && (w_cls_q != CLS_FAULT)) ? EXC_LOAD_ACCESS
                       : w_cause_q;

  assign lsu_rsp_valid_o = w_valid_q && (w_kind_q == XOP_PIPE);
  always_comb begin
    lsu_rsp_o = '0;
    lsu_rsp_o.hart = w_req_q.hart;
    lsu_rsp_o.status = w_status;
    lsu_rsp_o.rdata = (w_status == LSU_DONE) ? w_rdata : '0;
    lsu_rsp_o.cause = w_fault_cause;
  end

  // ---------------------------------------------------------------------------------------------
  // Slot write, store commit, MSHR allocation
  // ---------------------------------------------------------------------------------------------
  logic w_replay;
  assign pipe_park_o = lsu_rsp_valid_o && w_commit && (w_status == LSU_PARKED) && !w_next;
  assign w_replay = w_valid_q && (w_kind_q == XOP_REPLAY);
  assign pk_wr_valid_o = pipe_park_o || w_replay;
  assign pk_wr_state_o = (w_status == LSU_PARKED) ? w_state : SLOT_DONE;
  assign pk_wr_port_o = w_port;
  assign pk_wr_mshr_o = w_mshr;
  assign pk_wr_rdata_o = w_rdata;
  assign pk_wr_fault_o = (w_status == LSU_FAULT);
  assign pk_wr_cause_o = w_fault_cause;

  assign st_valid_o = lsu_rsp_valid_o && w_commit && (w_cls_q == CLS_STORE);
  assign st_to_tcm_o = w_to_tcm_q;
  assign st_device_o = w_device_q;
  assign st_cacheable_o = w_cacheable_q;
  assign st_wb_o = w_wb_q;
  assign fw_commit_o = lsu_rsp_valid_o && w_commit && w_fw_q;

  // Pop answered from the context queue's peek (DONE): it pops the queue when it commits.
  assign w_pop_hit_o = lsu_rsp_valid_o && (w_cls_q == CLS_FP) && w_pop_peek;
  assign ctq_pop_valid_o = w_pop_hit_o && w_commit;
  assign ctq_pop_hart_o = w_req_q.hart;

  // D-cache access: a committed cacheable pipeline load; a miss parks it for a line fill (or a
  // double-bit error replays it as a miss), a store-buffer wait is not a miss.
  assign hpm_access_o = lsu_rsp_valid_o && w_commit && (w_cls_q == CLS_CACHE);
  assign hpm_miss_o = hpm_access_o && (w_status == LSU_PARKED) && !w_sb_wait_q;

  // Double-bit data error: invalidate the line's way.
  assign inv_way_valid_o = w_cache_src && dec_double;

  // Demand misses allocate whether or not they commit (the fill is harmless); the prefetcher
  // takes the allocation port in cycles without one: the W trigger's target, else its pending
  // prefetch (with that prefetch's hart).
  // Write-allocate (Cfg.wb_dcache): a store of a write-back segment whose line missed in M and is
  // not in flight takes a free MSHR for its line (critical doubleword: the store's), unless a
  // demand miss waits for one; its store update then waits for the line.
  logic                   demand_alloc;
  logic                   st_alloc;
  logic                   pf_trig;
  logic                   pf_ok;
  logic                   pend_ok;
  logic                   pf_alloc;
  logic                   pend_alloc;
  line_addr_t             pf_line;
  line_addr_t             pend_line;
  logic       [HIdxW-1:0] pend_hidx;

  assign demand_alloc = w_valid_q && w_alloc;
  assign st_alloc = Cfg.wb_dcache && w_valid_q && (w_kind_q == XOP_PIPE) && (w_cls_q == CLS_STORE)
                    && w_wb_miss_q && !ms_match_i && ms_free_i && !wb_block && !xl_block
                    && !ms_waiting_i;
  assign pf_trig = w_valid_q && (w_cls_q == CLS_CACHE) && !w_sb_wait_q;
  // The target is in the trigger's segment: kept out when the trigger's segment is write-back.
  assign pf_ok = !(Cfg.wb_dcache && (evb_hold_pf_i || (w_wb_q && xl_hold_pf_i)));
  // The pending prefetch's segment is not kept: any exclusive sequence's line holds it back.
  assign pend_ok = !(Cfg.wb_dcache && (evb_hold_pend_i || xl_hold_pend_i));
  assign pend_line_o = pend_line;

  idscp_dc_prefetch #(
      .Cfg(Cfg)
  ) u_prefetch (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .enable_i         (prefetch_enable_i),
      .trig_valid_i     (pf_trig),
      .trig_line_i      (w_line),
      .trig_far_i       (w_far_q),
      .trig_hidx_i      (w_hidx),
      .next_free_i      (w_next_free_q),
      .next_mshr_match_i(ms_next_match_i),
      .trig_ok_i        (pf_ok),
      .pend_ok_i        (pend_ok),
      .demand_alloc_i   (demand_alloc || st_alloc),
      .mshr_free_i      (ms_free_i),
      .mshr_far_ok_i    (ms_far_ok_i),
      .mshr_waiting_i   (ms_waiting_i),
      .alloc_valid_i    (ms_alloc_o),
      .alloc_line_i     (ms_alloc_line_o),
      .pf_alloc_o       (pf_alloc),
      .pf_line_o        (pf_line),
      .pend_alloc_o     (pend_alloc),
      .pend_line_o      (pend_line),
      .pend_hidx_o      (pend_hidx)
  );

  assign ms_alloc_o = demand_alloc || pf_alloc || pend_alloc || st_alloc;
  always_comb begin
    ms_alloc_line_o = pend_line;
    if (demand_alloc || st_alloc) begin
      ms_alloc_line_o = w_line;
    end else if (pf_alloc) begin
      ms_alloc_line_o = pf_line;
    end
  end
  assign ms_alloc_dword_o = (demand_alloc || st_alloc) ? w_req_q.addr[4:3] : 2'd0;
  assign ms_alloc_hidx_o  = pend_alloc ? pend_hidx : w_hidx;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  `IDSCP_ASSERT(a_commit_with_rsp, lsu_commit_valid_i == lsu_rsp_valid_o, clk_i, rst_ni)
  `IDSCP_ASSERT(a_commit_hart, lsu_commit_valid_i |-> (lsu_commit_i.hart == lsu_rsp_o.hart), clk_i,
                rst_ni)
  `IDSCP_ASSERT(a_no_update_in_w, w_valid_q |-> (w_kind_q != XOP_UPDATE), clk_i, rst_ni)
  `IDSCP_ASSERT(a_alloc_onehot, $onehot0({demand_alloc, pf_alloc, pend_alloc, st_alloc}), clk_i,
                rst_ni)
  // A miss to a line in the eviction buffer never allocates: it waits for the write-back.
  `IDSCP_ASSERT(a_no_alloc_evb, (demand_alloc || st_alloc) |-> !wb_block, clk_i, rst_ni)
  // A line that an exclusive sequence keeps out of the cache is never allocated.
  `IDSCP_ASSERT(a_no_alloc_excl, (demand_alloc || st_alloc) |-> !xl_block, clk_i, rst_ni)
  `IDSCP_ASSERT(a_next_granted, w_next |-> w_tcm_gnt_q, clk_i, rst_ni)
  // The entry's next beat, from flops, is the doubleword the response carries.
  logic beat_for_w;
  assign beat_for_w = beat_valid_i && ms_match_i && !ms_beat_ready_i
                      && (beat_mshr_i == ms_match_idx_i);
  `IDSCP_ASSERT(a_beat_next, beat_for_w |-> (ms_beat_next_i == (beat_dword_i == w_req_q.addr[4:3])),
                clk_i, rst_ni)
  // A committed FAULT (its trap is taken) has no effect but the firewall event.
  `IDSCP_ASSERT_IMPLY(a_fault_commit_no_effect,
                      lsu_rsp_valid_o && w_commit && (w_status == LSU_FAULT),
                      !(pipe_park_o || st_valid_o || ctq_pop_valid_o || w_next), clk_i, rst_ni)
  `IDSCP_ASSERT(a_fw_is_fault, w_valid_q && w_fw_q |-> (w_status == LSU_FAULT), clk_i, rst_ni)

endmodule
