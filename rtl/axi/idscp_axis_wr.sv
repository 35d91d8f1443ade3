// idscp_axis_wr: write engine of the AXI subordinate.
// AW and W enter two-entry register slices; the active burst issues one beat per cycle, when its
// W beat is present, to its target (TCM write port, register-bus write port, or a local answer for
// the own block and decode errors). Each remote beat pushes {last, id} into an in-flight queue,
// popped in order by the responses; the worst response of a burst is accumulated and its B is
// pushed into the B queue when the last beat answers. A burst's last beat issues only when the B
// queue has a reserved place, so a response never waits. Before a beat to a different target
// than the beats still unanswered (and before every local beat) the engine waits for them.
// The first SLVERR beat of a burst (TCM error or poison, register-bus error, unassigned own-block
// offset) raises an error event on ev_o in the cycle it answers, with the beat address.
// Latency: AW and W accepted at t, first request at t+2; last TCM beat granted at g -> B at g+3.
// Throughput: one beat per cycle with a TCM that grants every cycle.
`include "idscp_assert.svh"

module idscp_axis_wr #(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain,
    parameter int unsigned InflightDepth = 4,
    parameter int unsigned BDepth = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // AXI write address, data and response channels
    input  logic                    s_aw_valid_i,
    output logic                    s_aw_ready_o,
    input  idscp_axi_pkg::axis_ax_t s_aw_i,
    input  logic                    s_w_valid_i,
    output logic                    s_w_ready_o,
    input  idscp_axi_pkg::axis_w_t  s_w_i,
    output logic                    s_b_valid_o,
    input  logic                    s_b_ready_i,
    output idscp_axi_pkg::axis_b_t  s_b_o,

    // TCM write requester
    output logic                tcm_req_valid_o,
    input  logic                tcm_req_ready_i,
    output idscp_pkg::tcm_req_t tcm_req_o,
    input  logic                tcm_rsp_valid_i,
    input  idscp_pkg::tcm_rsp_t tcm_rsp_i,

    // Register-bus write requester
    output logic               rb_req_valid_o,
    input  logic               rb_req_ready_i,
    output idscp_pkg::rb_req_t rb_req_o,
    input  logic               rb_rsp_valid_i,
    input  idscp_pkg::rb_rsp_t rb_rsp_i,

    // Own register block: a write of 1 to BOOT_CTRL bit 0
    output logic boot_set_o,

    // Error event of an SLVERR beat (combinational, at most one per cycle)
    output idscp_pkg::err_event_t ev_o
);

  import idscp_pkg::*;
  import idscp_axi_pkg::*;
  import idscp_axis_pkg::*;
  import idscp_regmap_pkg::*;

  `IDSCP_STATIC_ASSERT(gen_cfg_check, idscp_cfg_pkg::cfg_check(Cfg), "illegal configuration")
  `IDSCP_STATIC_ASSERT(gen_depth, (InflightDepth >= 3) && (BDepth >= 1), "queue depths")

  localparam int unsigned AxWidth = $bits(axis_ax_t);
  localparam int unsigned WWidth = $bits(axis_w_t);
  localparam int unsigned BWidth = $bits(axis_b_t);
  localparam int unsigned MetaWidth = 1 + AxiSIdW + AddrW;
  localparam int unsigned InflightCntW = $clog2(InflightDepth + 1);
  localparam int unsigned BCntW = $clog2(BDepth + 1);

  // ---------------------------------------------------------------------------------------------
  // AW and W register slices
  // ---------------------------------------------------------------------------------------------
  logic           aw_valid;
  logic           aw_pop;
  axis_ax_t       aw;
  logic           w_valid;
  logic           w_pop;
  axis_w_t        w;
  logic     [1:0] aw_count;
  logic     [1:0] w_count;

  idscp_fifo #(
      .Width(AxWidth),
      .Depth(2)
  ) u_aw_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (s_aw_valid_i),
      .in_ready_o (s_aw_ready_o),
      .in_data_i  (s_aw_i),
      .out_valid_o(aw_valid),
      .out_ready_i(aw_pop),
      .out_data_o (aw),
      .count_o    (aw_count)
  );

  idscp_fifo #(
      .Width(WWidth),
      .Depth(2)
  ) u_w_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (s_w_valid_i),
      .in_ready_o (s_w_ready_o),
      .in_data_i  (s_w_i),
      .out_valid_o(w_valid),
      .out_ready_i(w_pop),
      .out_data_o (w),
      .count_o    (w_count)
  );

  // ---------------------------------------------------------------------------------------------
  // Active burst
  // ---------------------------------------------------------------------------------------------
  logic                     act_q;
  addr_t                    addr_q;
  logic       [        1:0] size_q;
  axi_burst_e               burst_q;
  logic       [        3:0] wrap_len_q;
  logic       [        7:0] beats_left_q;  // beats after the current one
  logic       [AxiSIdW-1:0] id_q;
  axis_tgt_e                tgt_q;

  logic                     beat_fire;
  logic                     beat_last;

  assign beat_last = (beats_left_q == '0);
  assign aw_pop = aw_valid && (!act_q || (beat_fire && beat_last));
  assign w_pop = beat_fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_q <= 1'b0;
    end else if (aw_pop) begin
      act_q <= 1'b1;
    end else if (beat_fire && beat_last) begin
      act_q <= 1'b0;
    end
  end

  // The burst state is reset: the beat counter is control state, and a reset address keeps
  // the netlist's next-address logic out of unknown values before the first burst.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addr_q <= '0;
      size_q <= '0;
      burst_q <= axi_burst_e'(0);
      wrap_len_q <= '0;
      beats_left_q <= '0;
      id_q <= '0;
      tgt_q <= axis_tgt_e'(0);
    end else if (aw_pop) begin
      addr_q <= aw.addr;
      size_q <= aw.size[1:0];
      burst_q <= aw.burst;
      wrap_len_q <= aw.len[3:0];
      beats_left_q <= aw.len;
      id_q <= aw.id;
      tgt_q <= decode_target(aw.addr);
    end else if (beat_fire) begin
      addr_q <= next_beat_addr(addr_q, size_q, burst_q, wrap_len_q);
      beats_left_q <= beats_left_q - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Beat issue
  // ---------------------------------------------------------------------------------------------
  logic                         meta_ready;
  logic      [InflightCntW-1:0] meta_count;
  logic      [       BCntW-1:0] b_resv_q;  // bursts whose last beat issued, B not yet taken
  axis_tgt_e                    last_tgt_q;  // target of the unanswered beats
  logic                         local_beat;
  logic                         order_ok;
  logic                         b_room;
  logic                         can_issue;
  logic                         tcm_fire;
  logic                         rb_fire;
  logic                         local_fire;

  assign local_beat = (tgt_q == AXIS_TGT_OWN) || (tgt_q == AXIS_TGT_DECERR);
  assign order_ok = (meta_count == '0) || (!local_beat && (last_tgt_q == tgt_q));
  assign b_room = !beat_last || (b_resv_q != BCntW'(BDepth));
  assign can_issue = act_q && w_valid && order_ok && b_room && (local_beat || meta_ready);

  assign tcm_req_valid_o = can_issue && (tgt_q == AXIS_TGT_TCM);
  assign rb_req_valid_o = can_issue && (tgt_q == AXIS_TGT_RB);
  assign tcm_fire = tcm_req_valid_o && tcm_req_ready_i;
  assign rb_fire = rb_req_valid_o && rb_req_ready_i;
  assign local_fire = can_issue && local_beat;
  assign beat_fire = tcm_fire || rb_fire || local_fire;

  always_comb begin
    tcm_req_o = '0;
    tcm_req_o.master = TCM_MST_EXT;
    tcm_req_o.hart = CtrlHartId;
    tcm_req_o.addr = {addr_q[AddrW-1:2], 2'b00};
    tcm_req_o.op = TCM_OP_WRITE;
    tcm_req_o.amo = AMO_SWAP;
    tcm_req_o.be = addr_q[2] ? {w.strb, 4'h0} : {4'h0, w.strb};
    tcm_req_o.wdata = {w.data, w.data};
    tcm_req_o.tag = '0;
  end

  always_comb begin
    rb_req_o = '0;
    rb_req_o.master = RB_MST_EXT;
    rb_req_o.hart = CtrlHartId;
    rb_req_o.addr = {addr_q[AddrW-1:2], 2'b00};
    rb_req_o.write = 1'b1;
    rb_req_o.strb = w.strb;
    rb_req_o.wdata = w.data;
  end

  // Own block: BOOT_CTRL bit 0 is set by a write of 1 with strobe 0; other offsets answer SLVERR.
  logic own_hit;

  assign own_hit = (addr_q[RegBlockBits-1:2] == AXIS_BOOT_CTRL[RegBlockBits-1:2]);
  assign boot_set_o = local_fire && (tgt_q == AXIS_TGT_OWN) && own_hit && w.strb[0] && w.data[0];

  // ---------------------------------------------------------------------------------------------
  // In-flight queue and response accumulation
  // ---------------------------------------------------------------------------------------------
  logic                    meta_valid;
  logic                    meta_last;
  logic      [AxiSIdW-1:0] meta_id;
  addr_t                   meta_addr;
  logic                    rsp_valid;
  axi_resp_e               rsp_resp;
  axi_resp_e               acc_q;  // worst response so far of the answering burst
  axi_resp_e               burst_resp;
  logic                    b_push;
  axis_b_t                 b_in;
  logic                    b_in_ready;
  logic      [  BCntW-1:0] b_count;

  idscp_fifo #(
      .Width(MetaWidth),
      .Depth(InflightDepth)
  ) u_inflight (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (tcm_fire || rb_fire),
      .in_ready_o (meta_ready),
      .in_data_i  ({beat_last, id_q, addr_q}),
      .out_valid_o(meta_valid),
      .out_ready_i(tcm_rsp_valid_i || rb_rsp_valid_i),
      .out_data_o ({meta_last, meta_id, meta_addr}),
      .count_o    (meta_count)
  );

  // One answer per cycle: a remote response, or a local beat (only with nothing in flight).
  axis_err_cause_e rsp_cause;

  always_comb begin
    rsp_valid = 1'b1;
    rsp_resp  = AXI_RESP_OKAY;
    rsp_cause = AXIS_ERR_NONE;
    if (tcm_rsp_valid_i) begin
      rsp_resp  = (tcm_rsp_i.error || tcm_rsp_i.poison) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      rsp_cause = tcm_err_cause(tcm_rsp_i.error);
    end else if (rb_rsp_valid_i) begin
      rsp_resp  = rb_rsp_i.error ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      rsp_cause = AXIS_ERR_RB;
    end else if (local_fire) begin
      if (tgt_q == AXIS_TGT_DECERR) begin
        rsp_resp = AXI_RESP_DECERR;
      end else if (!own_hit) begin
        rsp_resp  = AXI_RESP_SLVERR;
        rsp_cause = AXIS_ERR_OWN_OFF;
      end
    end else begin
      rsp_valid = 1'b0;
    end
  end

  logic rsp_last;
  logic [AxiSIdW-1:0] rsp_id;

  assign rsp_last = local_fire ? beat_last : meta_last;
  assign rsp_id = local_fire ? id_q : meta_id;
  assign burst_resp = worse_resp(acc_q, rsp_resp);
  assign b_push = rsp_valid && rsp_last;
  assign b_in = '{id: rsp_id, resp: burst_resp};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q <= AXI_RESP_OKAY;
      b_resv_q <= '0;
      last_tgt_q <= AXIS_TGT_TCM;
    end else begin
      if (rsp_valid) begin
        acc_q <= rsp_last ? AXI_RESP_OKAY : burst_resp;
      end
      if (beat_fire) begin
        last_tgt_q <= tgt_q;
      end
      b_resv_q <= b_resv_q + BCntW'(beat_fire && beat_last) - BCntW'(s_b_valid_o && s_b_ready_i);
    end
  end

  idscp_fifo #(
      .Width(BWidth),
      .Depth(BDepth)
  ) u_b_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (b_push),
      .in_ready_o (b_in_ready),
      .in_data_i  (b_in),
      .out_valid_o(s_b_valid_o),
      .out_ready_i(s_b_ready_i),
      .out_data_o (s_b_o),
      .count_o    (b_count)
  );

  // ---------------------------------------------------------------------------------------------
  // Error event: the first SLVERR beat of each burst
  // ---------------------------------------------------------------------------------------------
  logic  ev_fire;
  logic  burst_logged_q;  // an event was raised for the answering burst
  addr_t rsp_addr;

  assign rsp_addr = local_fire ? addr_q : meta_addr;
  assign ev_fire  = rsp_valid && (rsp_resp == AXI_RESP_SLVERR) && !burst_logged_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_logged_q <= 1'b0;
    end else if (rsp_valid) begin
      burst_logged_q <= !rsp_last && (burst_logged_q || ev_fire);
    end
  end

  always_comb begin
    ev_o = '0;
    if (ev_fire) begin
      ev_o = axis_err_event(rsp_cause, 1'b1, rsp_id, rsp_addr);
    end
  end

  logic unused_wr;
  assign unused_wr = ^{aw.prot, aw.size[2], aw_count, w_count, b_count, tcm_rsp_i.rdata,
                       tcm_rsp_i.tag, tcm_rsp_i.sc_fail, rb_rsp_i.rdata, meta_valid, w.last};

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  `IDSCP_ASSERT_HANDSHAKE(a_aw_hs, s_aw_valid_i, s_aw_ready_o, s_aw_i, clk_i, rst_ni)
  `IDSCP_ASSERT_HANDSHAKE(a_w_hs, s_w_valid_i, s_w_ready_o, s_w_i, clk_i, rst_ni)
  `IDSCP_ASSERT_HANDSHAKE(a_b_hs, s_b_valid_o, s_b_ready_i, s_b_o, clk_i, rst_ni)
  `IDSCP_ASSERT_HANDSHAKE(a_tcm_hs, tcm_req_valid_o, tcm_req_ready_i, tcm_req_o, clk_i, rst_ni)
  `IDSCP_ASSERT_HANDSHAKE(a_rb_hs, rb_req_valid_o, rb_req_ready_i, rb_req_o, clk_i, rst_ni)
  // A WRAP burst starts at an address aligned to its transfer size.
  logic aw_addr_aligned;
  assign aw_addr_aligned = (s_aw_i.addr & ((32'd1 << s_aw_i.size) - 1)) == '0;
  `IDSCP_ASSERT_IMPLY(a_aw_size, s_aw_valid_i, s_aw_i.size <= 3'd2, clk_i, rst_ni)
  `IDSCP_ASSERT_IMPLY(a_aw_wrap, s_aw_valid_i && (s_aw_i.burst == AXI_BURST_WRAP),
                      (s_aw_i.len inside {8'd1, 8'd3, 8'd7, 8'd15}) && aw_addr_aligned, clk_i,
                      rst_ni)
  // An INCR burst stays inside its 4 KB page (the address adder is 12 bits wide).
  `IDSCP_ASSERT_IMPLY(
      a_aw_page, s_aw_valid_i && (s_aw_i.burst == AXI_BURST_INCR),
      (((32'(s_aw_i.addr[11:0]) >> s_aw_i.size) + 32'(s_aw_i.len)) << s_aw_i.size) < 32'h1000,
      clk_i, rst_ni)
  `IDSCP_ASSERT_IMPLY(a_aw_burst, s_aw_valid_i, s_aw_i.burst != 2'b11, clk_i, rst_ni)
  `IDSCP_ASSERT_IMPLY(a_wlast, beat_fire, w.last == beat_last, clk_i, rst_ni)
  `IDSCP_ASSERT_IMPLY(a_rsp_expected, tcm_rsp_valid_i || rb_rsp_valid_i, meta_valid, clk_i, rst_ni)
  `IDSCP_ASSERT(a_one_rsp, !(tcm_rsp_valid_i && rb_rsp_valid_i), clk_i, rst_ni)
  `IDSCP_ASSERT(a_local_alone, !(local_fire && (tcm_rsp_valid_i || rb_rsp_valid_i)), clk_i, rst_ni)
  // The B place is reserved when the last beat issues, so the B queue never refuses.
  `IDSCP_ASSERT_IMPLY(a_b_room, b_push, b_in_ready, clk_i, rst_ni)
  `IDSCP_ASSERT(a_b_resv_bound, b_resv_q <= BCntW'(BDepth), clk_i, rst_ni)

endmodule
