// idscp_axim_top: AXI4 manager (64-bit data, 40-bit address) of the memory-port sources.
// Arbitration: control-core fetch, control-core data, then the other five sources as a
// round-robin group, with an anti-starvation counter so that the group is never starved. A
// request is accepted when a transaction slot is free, no busy slot has the same AXI ID and the
// issue register is free (a denied compute request needs no issue register: it is completed
// locally with an error). The issue register maps the address through the segment table, forms
// AR or AW+W (ID {src, hart, epoch, tag}; AxCACHE and AxPROT from the segment and the request;
// refills are 4-beat WRAP bursts at the critical doubleword; AxLOCK for an exclusive access of
// the compute uncached port, Cfg.axi_exclusive only, whose AxCACHE is never cacheable or
// bufferable) and pushes them into two-entry register slices that drive the AXI channels. R and
// B are taken every cycle (rready = bready = 1) and completed through the transaction table
// (idscp_axim_txn), which also times out requests.
// Write-back bursts (Cfg.wb_dcache, D-cache source only): a write with burst set is the first of
// four beats of a line, presented as four consecutive requests; the first takes the slot and AW
// (len 3, INCR, line-aligned), the next three enter W only, with only that source accepted until
// the fourth (no W interleaving); the burst's acknowledge, a local one (denial, time-out) included,
// is delivered only after the fourth beat's acceptance. WUSER carries the beat's poison.
// Latency: request accepted at t, AR or AW/W valid at t+2; response at the pins at u, rsp at u+2.
// Handshakes: valid/ready on the memory port and the AXI request channels; responses to the
// sources are valid-only and never back-pressured.
`include "idscp_assert.svh"

module idscp_axim_top #(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain
) (
    input logic clk_i,
    input logic rst_ni,

    // Memory-port requests and responses, index = mem_src_e value
    input  logic                [idscp_pkg::NumMemSrcs-1:0] req_valid_i,
    output logic                [idscp_pkg::NumMemSrcs-1:0] req_ready_o,
    input  idscp_pkg::mem_req_t [idscp_pkg::NumMemSrcs-1:0] req_i,
    output logic                [idscp_pkg::NumMemSrcs-1:0] rsp_valid_o,
    output idscp_pkg::mem_rsp_t [idscp_pkg::NumMemSrcs-1:0] rsp_o,

    // Segment-table register block (responder)
    input  logic                                              rb_req_valid_i,
    output logic                                              rb_req_ready_o,
    input  idscp_pkg::rb_req_t                                rb_req_i,
    output logic                                              rb_rsp_valid_o,
    output idscp_pkg::rb_rsp_t                                rb_rsp_o,
    output idscp_pkg::seg_attr_t [idscp_pkg::NumSegments-1:0] seg_attr_o,

    // AXI4 manager port
    output logic                    m_aw_valid_o,
    input  logic                    m_aw_ready_i,
    output idscp_axi_pkg::axim_ax_t m_aw_o,
    output logic                    m_w_valid_o,
    input  logic                    m_w_ready_i,
    output idscp_axi_pkg::axim_w_t  m_w_o,
    input  logic                    m_b_valid_i,
    output logic                    m_b_ready_o,
    input  idscp_axi_pkg::axim_b_t  m_b_i,
    output logic                    m_ar_valid_o,
    input  logic                    m_ar_ready_i,
    output idscp_axi_pkg::axim_ax_t m_ar_o,
    input  logic                    m_r_valid_i,
    output logic                    m_r_ready_o,
    input  idscp_axi_pkg::axim_r_t  m_r_i,

    // Bus error events to the error management unit
    output idscp_pkg::err_event_t err_o
);

  import idscp_pkg::*;
  import idscp_axi_pkg::*;

  `IDSCP_STATIC_ASSERT(gen_cfg_check, idscp_cfg_pkg::cfg_check(Cfg), "illegal configuration")
  `IDSCP_STATIC_ASSERT(gen_src_count, NumMemSrcs == 8, "arbitration groups assume 8 sources")

  localparam int unsigned TimeoutW = 24;
  localparam int unsigned StarveCntW = 4;
  localparam logic [StarveCntW-1:0] StarveLimit = StarveCntW'(8);
  localparam int unsigned NumCcSrcs = 2;  // CC_I and CC_D: fixed priority
  // The trace source (the last one) takes part in the arbitration only with Cfg.trace.
  localparam int unsigned NumArbSrcs = Cfg.trace ? NumMemSrcs : NumMemSrcs - 1;
  localparam int unsigned NumGrpSrcs = NumArbSrcs - NumCcSrcs;
  localparam int unsigned GrpIdxW = $clog2(NumGrpSrcs);
  localparam int unsigned SrcIdxW = $clog2(NumMemSrcs);
  localparam int unsigned TopLevelReqs = NumCcSrcs + 1;  // CC_I, CC_D, the group
  localparam int unsigned TopIdxW = $clog2(TopLevelReqs);
  localparam logic [7:0] RefillLen = 8'd3;  // 4 beats
  localparam logic [2:0] RefillSize = 3'd3;  // 8 bytes
  localparam int unsigned AxWidth = $bits(axim_ax_t);
  localparam int unsigned WWidth = $bits(axim_w_t);

  typedef logic [AxiIdW-1:0] axi_id_t;

  function automatic logic is_cmp_src(int unsigned src);
    return (src == int'(MEM_SRC_IC)) || (src == int'(MEM_SRC_DC)) ||
           (src == int'(MEM_SRC_SB)) || (src == int'(MEM_SRC_UNC));
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Segment table
  // ---------------------------------------------------------------------------------------------
  seg_attr_t [NumSegments-1:0] seg_attr;
  logic      [   TimeoutW-1:0] timeout;
  // Timed-out ID table: retire command and state for XTAB.
  localparam int unsigned XtabCountW = $clog2(Cfg.axi_outstanding + 1);
  logic                  xtab_retire;
  logic [XtabCountW-1:0] xtab_count;
  logic                  xtab_full;
  logic [XtabCountW-1:0] xtab_held;

  idscp_axim_segtab #(
      .Cfg     (Cfg),
      .TimeoutW(TimeoutW)
  ) u_segtab (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rb_req_valid_i(rb_req_valid_i),
      .rb_req_ready_o(rb_req_ready_o),
      .rb_req_i      (rb_req_i),
      .rb_rsp_valid_o(rb_rsp_valid_o),
      .rb_rsp_o      (rb_rsp_o),
      .seg_attr_o    (seg_attr),
      .timeout_o     (timeout),
      .retire_o      (xtab_retire),
      .xtab_count_i  (xtab_count),
      .xtab_full_i   (xtab_full),
      .held_count_i  (xtab_held)
  );

  assign seg_attr_o = seg_attr;

  // ---------------------------------------------------------------------------------------------
  // Per-source request checks: ID, same-ID stall, segment denial
  // ---------------------------------------------------------------------------------------------
  logic [NumMemSrcs-1:0][AxiIdW-1:0] src_id;
  logic [NumMemSrcs-1:0]             same_id;
  logic [NumMemSrcs-1:0]             deny;

  always_comb begin
    for (int unsigned s = 0; s < NumMemSrcs; s++) begin
      src_id[s] = {3'(s), req_i[s].hart, req_i[s].epoch, req_i[s].tag};
      deny[s]   = is_cmp_src(s) && !seg_attr[req_i[s].addr[AddrW-1:SegmentBits]].cmp_enable;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Issue register and arbitration
  // ---------------------------------------------------------------------------------------------
  logic     iss_valid_q;
  mem_req_t iss_q;
  logic     iss_wonly_q;  // a later beat of a write-back burst: W only
  logic     iss_wlast_q;  // the W beat is the last of its burst
  logic     iss_fire;
  logic     iss_free;
  logic     slot_avail;
  logic     ar_in_ready;
  logic     aw_in_ready;
  logic     w_in_ready;

  assign iss_fire = iss_valid_q && (iss_q.write ? ((aw_in_ready || iss_wonly_q) && w_in_ready)
                                                : ar_in_ready);
  assign iss_free = !iss_valid_q || iss_fire;

  logic [  NumMemSrcs-1:0] cand;
  logic [TopLevelReqs-1:0] top_req;
  logic [TopLevelReqs-1:0] top_gnt;
  logic [     TopIdxW-1:0] top_gnt_idx;
  logic [  NumGrpSrcs-1:0] grp_gnt;
  logic [     GrpIdxW-1:0] grp_gnt_idx;
  logic                    accept;
  logic                    accept_arb;  // a request through the arbiters (takes a slot)
  logic [     SrcIdxW-1:0] acc_src;
  logic [  NumMemSrcs-1:0] gnt;
  // Open write-back burst: the beats after the first (Cfg.wb_dcache only).
  logic                    wb_open_q;
  logic [             1:0] wb_beat_q;  // beats of the open burst accepted so far
  logic                    wb_deny_q;  // its first beat was denied: the later beats are dropped
  logic                    wb_beat;  // a later beat of the open burst accepted in this cycle

  always_comb begin
    for (int unsigned s = 0; s < NumMemSrcs; s++) begin
      cand[s] = req_valid_i[s] && !same_id[s] && slot_avail && (deny[s] || iss_free) && !wb_open_q;
    end
  end

  assign top_req = {|cand[NumArbSrcs-1:NumCcSrcs], cand[NumCcSrcs-1:0]};
  // A starved requester whose candidate bit dropped (issue register or slot taken) gets no grant
  // and nobody else is granted in that cycle, so acceptance follows the grant, not the requests.
  assign accept_arb = (top_gnt != '0);
  assign accept = accept_arb || wb_beat;

  idscp_starve_arb #(
      .N   (TopLevelReqs),
      .CntW(StarveCntW)
  ) u_top_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (top_req),
      .block_i  (1'b0),
      .advance_i(accept),
      .limit_i  (StarveLimit),
      .gnt_o    (top_gnt),
      .gnt_idx_o(top_gnt_idx)
  );

  idscp_rr_arb #(
      .N(NumGrpSrcs)
  ) u_grp_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (cand[NumArbSrcs-1:NumCcSrcs]),
      .advance_i(top_gnt[NumCcSrcs]),
      .gnt_o    (grp_gnt),
      .gnt_idx_o(grp_gnt_idx)
  );

  assign gnt = wb_beat ? NumMemSrcs'(1) << MEM_SRC_DC
             : NumMemSrcs'({top_gnt[NumCcSrcs] ? grp_gnt : '0, top_gnt[NumCcSrcs-1:0]});
  assign acc_src = wb_beat ? SrcIdxW'(MEM_SRC_DC)
                 : top_gnt[NumCcSrcs] ? SrcIdxW'(grp_gnt_idx) + SrcIdxW'(NumCcSrcs)
                 : SrcIdxW'(top_gnt_idx);
  assign req_ready_o = gnt;

  if (!Cfg.trace) begin : gen_no_trace_src
    // Without the trace unit its source is tied off and never a candidate.
    logic unused_trace_cand;
    assign unused_trace_cand = cand[NumMemSrcs-1];
  end

  logic     acc_deny;
  mem_req_t acc_req;
  logic     acc_load;  // the accepted request enters the issue register

  assign acc_req  = req_i[acc_src];
  assign acc_deny = wb_beat ? wb_deny_q : deny[acc_src];
  assign acc_load = accept && !acc_deny;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iss_valid_q <= 1'b0;
    end else if (acc_load) begin
      iss_valid_q <= 1'b1;
    end else if (iss_fire) begin
      iss_valid_q <= 1'b0;
    end
  end

  // The issue register carries the source index in src (not the source's own field).
  always_ff @(posedge clk_i) begin
    if (acc_load) begin
      iss_q <= acc_req;
      iss_q.src <= mem_src_e'(acc_src);
    end
  end

  // Write-back bursts: the first beat opens the burst, the fourth closes it. Without the
  // write-back D-cache no request is a write burst and the state stays closed.
  if (Cfg.wb_dcache) begin : gen_wb_burst
    logic wb_first;
    assign wb_first = accept_arb && (acc_src == SrcIdxW'(MEM_SRC_DC)) && acc_req.write
                      && acc_req.burst;
    assign wb_beat = wb_open_q && req_valid_i[MEM_SRC_DC] && (wb_deny_q || iss_free);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wb_open_q <= 1'b0;
        wb_beat_q <= '0;
        wb_deny_q <= 1'b0;
      end else if (wb_first) begin
        wb_open_q <= 1'b1;
        wb_beat_q <= 2'd1;
        wb_deny_q <= acc_deny;
      end else if (wb_beat) begin
        wb_beat_q <= wb_beat_q + 1'b1;
        if (wb_beat_q == 2'd3) begin
          wb_open_q <= 1'b0;
        end
      end
    end

    // The issue register's beat kind: W only (a later beat), the last beat of its burst.
    always_ff @(posedge clk_i) begin
      if (acc_load) begin
        iss_wonly_q <= wb_beat;
        iss_wlast_q <= !(acc_req.write && acc_req.burst) || (wb_beat && (wb_beat_q == 2'd3));
      end
    end

    `IDSCP_ASSERT_IMPLY(a_wb_beat_form, wb_beat, req_i[MEM_SRC_DC].write && req_i[MEM_SRC_DC].burst,
                        clk_i, rst_ni)
`ifndef SYNTHESIS
    // The open burst is not acknowledged before its fourth beat (its ID is in no other slot).
    axi_id_t wb_id_q;
    axi_id_t dc_rsp_id;
    always_ff @(posedge clk_i) begin
      if (wb_first) begin
        wb_id_q <= src_id[MEM_SRC_DC];
      end
    end
    assign dc_rsp_id = {
      3'(MEM_SRC_DC), rsp_o[MEM_SRC_DC].hart, rsp_o[MEM_SRC_DC].epoch, rsp_o[MEM_SRC_DC].tag
    };
    `IDSCP_ASSERT(a_wb_ack_after_last,
                  !(wb_open_q && rsp_valid_o[MEM_SRC_DC] &&
                  rsp_o[MEM_SRC_DC].write && (dc_rsp_id == wb_id_q)),
                  clk_i, rst_ni)
`endif
  end else begin : gen_no_wb_burst
    assign wb_beat     = 1'b0;
    assign wb_open_q   = 1'b0;
    assign wb_beat_q   = '0;
    assign wb_deny_q   = 1'b0;
    assign iss_wonly_q = 1'b0;
    assign iss_wlast_q = 1'b1;
    logic unused_wb_beat;
    assign unused_wb_beat = ^wb_beat_q;
  end

  // ---------------------------------------------------------------------------------------------
  // Transaction table
  // ---------------------------------------------------------------------------------------------
  idscp_axim_txn #(
      .Cfg     (Cfg),
      .TimeoutW(TimeoutW)
  ) u_txn (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .src_id_i     (src_id),
      .same_id_o    (same_id),
      .slot_avail_o (slot_avail),
      .alloc_i      (accept_arb),
      .alloc_id_i   (src_id[acc_src]),
      .alloc_addr_i (acc_req.addr),
      .alloc_write_i(acc_req.write),
      .alloc_burst_i(acc_req.burst),
      .alloc_deny_i (acc_deny),
      .alloc_wb_i   (acc_req.write && acc_req.burst),
      .wb_open_i    (wb_open_q),
      .timeout_i    (timeout),
      .retire_i     (xtab_retire),
      .xtab_count_o (xtab_count),
      .xtab_full_o  (xtab_full),
      .held_count_o (xtab_held),
      .m_b_valid_i  (m_b_valid_i),
      .m_b_ready_o  (m_b_ready_o),
      .m_b_i        (m_b_i),
      .m_r_valid_i  (m_r_valid_i),
      .m_r_ready_o  (m_r_ready_o),
      .m_r_i        (m_r_i),
      .rsp_valid_o  (rsp_valid_o),
      .rsp_o        (rsp_o),
      .err_o        (err_o)
  );

  // ---------------------------------------------------------------------------------------------
  // AXI request formation from the issue register
  // ---------------------------------------------------------------------------------------------
  seg_attr_t iss_seg;
  axim_ax_t  iss_ax;
  axim_w_t   iss_w;

  assign iss_seg = seg_attr[iss_q.addr[AddrW-1:SegmentBits]];

  always_comb begin
    iss_ax = '0;
    iss_ax.id = {iss_q.src, iss_q.hart, iss_q.epoch, iss_q.tag};
    iss_ax.addr = {iss_seg.axi_base, iss_q.addr[SegmentBits-1:0]};
    iss_ax.len = '0;
    iss_ax.size = {1'b0, iss_q.size};
    iss_ax.burst = AXI_BURST_INCR;
    if (Cfg.wb_dcache && iss_q.burst && iss_q.write) begin
      // Write-back burst: the whole line in address order.
      iss_ax.addr[4:0] = '0;
      iss_ax.len = RefillLen;
      iss_ax.size = RefillSize;
    end else if (iss_q.burst) begin
      iss_ax.addr[2:0] = '0;
      iss_ax.len = RefillLen;
      iss_ax.size = RefillSize;
      iss_ax.burst = AXI_BURST_WRAP;
    end
    iss_ax.lock = Cfg.axi_exclusive && iss_q.excl;
    // An exclusive access is never marked cacheable or bufferable (AMBA AXI, section A7.2.4), so
    // that no cache or write buffer between the manager and the subordinate's monitor answers it.
    if (iss_seg.device) begin
      iss_ax.cache = AXI_CACHE_DEVICE;
    end else if (Cfg.axi_exclusive && iss_q.excl) begin
      iss_ax.cache = idscp_axi_pkg::AXI_CACHE_NORMAL_NC_NB;
    end else if (iss_seg.cacheable) begin
      iss_ax.cache = AXI_CACHE_NORMAL;
    end else begin
      iss_ax.cache = idscp_axi_pkg::AXI_CACHE_NORMAL_NC;
    end
    iss_ax.prot = {iss_q.instr, 1'b0, iss_q.privileged};
    iss_ax.qos  = '0;
  end

  assign iss_w = '{
          data: iss_q.wdata,
          strb: iss_q.wstrb,
          last: iss_wlast_q,
          user: Cfg.wb_dcache && iss_q.wuser
      };

  // ---------------------------------------------------------------------------------------------
  // Register slices on AR, AW and W (two entries: full throughput, ready from flops)
  // ---------------------------------------------------------------------------------------------
  logic       ar_push;
  logic       aw_push;
  logic       w_push;
  logic [1:0] ar_slice_count;
  logic [1:0] aw_slice_count;
  logic [1:0] w_slice_count;

  assign ar_push = iss_fire && !iss_q.write;
  assign aw_push = iss_fire && iss_q.write && !iss_wonly_q;
  assign w_push  = iss_fire && iss_q.write;

  idscp_fifo #(
      .Width(AxWidth),
      .Depth(2)
  ) u_ar_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (ar_push),
      .in_ready_o (ar_in_ready),
      .in_data_i  (iss_ax),
      .out_valid_o(m_ar_valid_o),
      .out_ready_i(m_ar_ready_i),
      .out_data_o (m_ar_o),
      .count_o    (ar_slice_count)
  );

  idscp_fifo #(
      .Width(AxWidth),
      .Depth(2)
  ) u_aw_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (aw_push),
      .in_ready_o (aw_in_ready),
      .in_data_i  (iss_ax),
      .out_valid_o(m_aw_valid_o),
      .out_ready_i(m_aw_ready_i),
      .out_data_o (m_aw_o),
      .count_o    (aw_slice_count)
  );

  // WUSER exists only with the write-back D-cache (its write-backs carry poison); without it the
  // slice does not hold the bit and WUSER is 0.
  localparam int unsigned WSliceW = Cfg.wb_dcache ? WWidth : WWidth - 1;
  logic [WSliceW-1:0] w_slice_out;

  idscp_fifo #(
      .Width(WSliceW),
      .Depth(2)
  ) u_w_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (w_push),
      .in_ready_o (w_in_ready),
      .in_data_i  (iss_w[WWidth-1-:WSliceW]),
      .out_valid_o(m_w_valid_o),
      .out_ready_i(m_w_ready_i),
      .out_data_o (w_slice_out),
      .count_o    (w_slice_count)
  );

  if (Cfg.wb_dcache) begin : gen_wuser
    assign m_w_o = w_slice_out;
  end else begin : gen_no_wuser
    assign m_w_o = {w_slice_out, 1'b0};
    logic unused_wuser;
    assign unused_wuser = iss_w.user;
  end

  // The compute-enable bit is checked at acceptance, not at issue, and the exclusive-capable bit
  // by the load-store unit; the slice levels are not needed (their ready is the flow control).
  logic unused_iss;
  assign unused_iss = ^{iss_seg.cmp_enable, iss_seg.excl, iss_seg.wb, ar_slice_count,
                       aw_slice_count, w_slice_count};

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  `IDSCP_ASSERT_ONEHOT0(a_gnt_onehot, gnt, clk_i, rst_ni)
  `IDSCP_ASSERT_IMPLY(a_gnt_valid, accept, req_valid_i[acc_src], clk_i, rst_ni)
  `IDSCP_ASSERT_HANDSHAKE(a_aw_hs, m_aw_valid_o, m_aw_ready_i, m_aw_o, clk_i, rst_ni)
  `IDSCP_ASSERT_HANDSHAKE(a_w_hs, m_w_valid_o, m_w_ready_i, m_w_o, clk_i, rst_ni)
  `IDSCP_ASSERT_HANDSHAKE(a_ar_hs, m_ar_valid_o, m_ar_ready_i, m_ar_o, clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(a_ar_valid_known, m_ar_valid_o, clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(a_aw_valid_known, m_aw_valid_o, clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(a_w_valid_known, m_w_valid_o, clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(a_req_ready_known, req_ready_o, clk_i, rst_ni)
  // AW and the first W beat of a write are pushed in the same cycle.
  `IDSCP_ASSERT_IMPLY(a_aw_w_ready, aw_push, aw_in_ready && w_in_ready, clk_i, rst_ni)
  // An exclusive access leaves with a non-cacheable, non-bufferable AxCACHE.
  `IDSCP_ASSERT_IMPLY(a_excl_cache, iss_fire && iss_ax.lock,
                      iss_ax.cache[3:2] == 2'b00 && !iss_ax.cache[0], clk_i, rst_ni)

  for (genvar s = 0; s < NumMemSrcs; s++) begin : gen_src_checks
    `IDSCP_ASSERT_HANDSHAKE(a_req_hs, req_valid_i[s], req_ready_o[s], req_i[s], clk_i, rst_ni)
    `IDSCP_ASSERT_IMPLY(a_req_src, req_valid_i[s], req_i[s].src == mem_src_e'(s), clk_i, rst_ni)
    // Bursts are reads, except the D-cache's write-backs (Cfg.wb_dcache).
    if (Cfg.wb_dcache && (s == MEM_SRC_DC)) begin : gen_wb_src
      `IDSCP_ASSERT_IMPLY(a_wb_burst_size, req_valid_i[s] && req_i[s].burst && req_i[s].write,
                          req_i[s].size == 2'd3, clk_i, rst_ni)
    end else begin : gen_rd_burst
      `IDSCP_ASSERT_IMPLY(a_burst_read, req_valid_i[s] && req_i[s].burst, !req_i[s].write, clk_i,
                          rst_ni)
      `IDSCP_ASSERT(a_no_wuser, !(req_valid_i[s] && req_i[s].wuser), clk_i, rst_ni)
    end
    // Exclusive accesses: single naturally aligned words of the compute uncached port only.
    if (Cfg.axi_exclusive && (s == MEM_SRC_UNC)) begin : gen_excl_form
      `IDSCP_ASSERT_IMPLY(
          a_excl_form, req_valid_i[s] && req_i[s].excl,
          !req_i[s].burst && (req_i[s].size == 2'd2) && (req_i[s].addr[1:0] == 2'b00), clk_i,
          rst_ni)
    end else begin : gen_no_excl
      `IDSCP_ASSERT(a_no_excl, !(req_valid_i[s] && req_i[s].excl), clk_i, rst_ni)
    end
  end

`ifndef SYNTHESIS
  // An exclusive write is accepted only after an exclusive read with the same ID, address and
  // size, and no other exclusive request of that ID in between (AXI exclusive pair). The ID of
  // the uncached port is {hart, epoch, tag}; simulation bookkeeping, one entry per ID.
  if (Cfg.axi_exclusive) begin : gen_excl_pair
    localparam int unsigned XIdW = HartIdW + EpochW + MemTagW;
    logic  [2**XIdW-1:0] xrd_valid_q;
    addr_t               xrd_addr_q  [2**XIdW];
    logic  [   XIdW-1:0] acc_xid;
    logic                acc_excl;
    assign acc_xid  = {acc_req.hart, acc_req.epoch, acc_req.tag};
    assign acc_excl = accept && !acc_deny && acc_req.excl;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        xrd_valid_q <= '0;
      end else if (acc_excl) begin
        xrd_valid_q[acc_xid] <= !acc_req.write;
      end
    end
    always_ff @(posedge clk_i) begin
      if (acc_excl && !acc_req.write) begin
        xrd_addr_q[acc_xid] <= acc_req.addr;
      end
    end
    `IDSCP_ASSERT_IMPLY(a_excl_pair, acc_excl && acc_req.write,
                        xrd_valid_q[acc_xid] && (xrd_addr_q[acc_xid] == acc_req.addr), clk_i,
                        rst_ni)
  end
`endif

endmodule
