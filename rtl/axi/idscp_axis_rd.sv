// idscp_axis_rd: read engine of the AXI subordinate.
// AR enters a two-entry register slice; the active burst issues one beat per cycle to its target
// (TCM read port, register-bus read port, or a local answer for the own block and decode errors).
// Every beat reserves an entry of the R buffer (RDepth entries, circular) when it issues; the
// response fills the entry in order, and R is driven from the entry at the read pointer. A beat
// issues only with a free entry, so TCM responses (fixed latency, never back-pressured) always
// find room. Before a beat to a different target than the beats still unanswered, the engine
// waits for them, so that responses fill the buffer in issue order.
// The first SLVERR beat of a burst (TCM error or poison, register-bus error, unassigned own-block
// offset) raises an error event on ev_o in the cycle its entry fills, with the beat address.
// Latency: AR accepted at t, first request at t+2; TCM granted at g -> R valid at g+3.
// Throughput: one beat per cycle with a TCM that grants every cycle and R not back-pressured.
`include "idscp_assert.svh"

module idscp_axis_rd #(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain,
    parameter int unsigned RDepth = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // AXI read address and data channels
    input  logic                    s_ar_valid_i,
    output logic                    s_ar_ready_o,
    input  idscp_axi_pkg::axis_ax_t s_ar_i,
    output logic                    s_r_valid_o,
    input  logic                    s_r_ready_i,
    output idscp_axi_pkg::axis_r_t  s_r_o,

    // TCM read requester
    output logic                tcm_req_valid_o,
    input  logic                tcm_req_ready_i,
    output idscp_pkg::tcm_req_t tcm_req_o,
    input  logic                tcm_rsp_valid_i,
    input  idscp_pkg::tcm_rsp_t tcm_rsp_i,

    // Register-bus read requester
    output logic               rb_req_valid_o,
    input  logic               rb_req_ready_i,
    output idscp_pkg::rb_req_t rb_req_o,
    input  logic               rb_rsp_valid_i,
    input  idscp_pkg::rb_rsp_t rb_rsp_i,

    // Own register block read value (BOOT_CTRL)
    input idscp_pkg::word_t own_rdata_i,

    // Error event of an SLVERR beat (combinational, at most one per cycle)
    output idscp_pkg::err_event_t ev_o
);

  import idscp_pkg::*;
  import idscp_axi_pkg::*;
  import idscp_axis_pkg::*;
  import idscp_regmap_pkg::*;

  `IDSCP_STATIC_ASSERT(gen_cfg_check, idscp_cfg_pkg::cfg_check(Cfg), "illegal configuration")
  `IDSCP_STATIC_ASSERT(
      gen_depth, (RDepth >= 2) && ((RDepth & (RDepth - 1)) == 0) && (RDepth <= (1 << TcmTagW)),
      "R buffer depth: power of two, fits the tag")

  localparam int unsigned PtrW = $clog2(RDepth);
  localparam int unsigned CntW = $clog2(RDepth + 1);
  localparam int unsigned AxWidth = $bits(axis_ax_t);

  // ---------------------------------------------------------------------------------------------
  // AR register slice
  // ---------------------------------------------------------------------------------------------
  logic           ar_valid;
  logic           ar_pop;
  axis_ax_t       ar;
  logic     [1:0] ar_count;

  idscp_fifo #(
      .Width(AxWidth),
      .Depth(2)
  ) u_ar_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (s_ar_valid_i),
      .in_ready_o (s_ar_ready_o),
      .in_data_i  (s_ar_i),
      .out_valid_o(ar_valid),
      .out_ready_i(ar_pop),
      .out_data_o (ar),
      .count_o    (ar_count)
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

  logic                     beat_fire;  // the current beat issues this cycle
  logic                     beat_last;

  assign beat_last = (beats_left_q == '0);
  assign ar_pop = ar_valid && (!act_q || (beat_fire && beat_last));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_q <= 1'b0;
    end else if (ar_pop) begin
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
    end else if (ar_pop) begin
      addr_q <= ar.addr;
      size_q <= ar.size[1:0];
      burst_q <= ar.burst;
      wrap_len_q <= ar.len[3:0];
      beats_left_q <= ar.len;
      id_q <= ar.id;
      tgt_q <= decode_target(ar.addr);
    end else if (beat_fire) begin
      addr_q <= next_beat_addr(addr_q, size_q, burst_q, wrap_len_q);
      beats_left_q <= beats_left_q - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // R buffer: reservation at issue, fill in order, read at the head
  // ---------------------------------------------------------------------------------------------
  logic [RDepth-1:0] filled_q;
  logic [RDepth-1:0][AxiSDataW-1:0] data_q;
  axi_resp_e [RDepth-1:0] resp_q;
  logic [RDepth-1:0] last_q;
  logic [RDepth-1:0][AxiSIdW-1:0] rid_q;
  logic [RDepth-1:0] lane_q;  // addr[2]: 32-bit half of the TCM doubleword
  addr_t [RDepth-1:0] baddr_q;  // beat address, for the error event
  logic [PtrW-1:0] alloc_ptr_q;
  logic [PtrW-1:0] fill_ptr_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic [CntW-1:0] resv_cnt_q;  // entries allocated and not yet popped
  logic [CntW-1:0] unfilled_cnt_q;  // beats issued and not yet answered
  axis_tgt_e last_tgt_q;  // target of the unanswered beats

  logic room;
  logic order_ok;
  logic local_beat;
  logic tcm_fire;
  logic rb_fire;
  logic fill;
  logic r_pop;
  word_t fill_data;
  axi_resp_e fill_resp;
  axis_err_cause_e fill_cause;

  assign room = (resv_cnt_q != CntW'(RDepth));
  assign local_beat = (tgt_q == AXIS_TGT_OWN) || (tgt_q == AXIS_TGT_DECERR);
  // Local beats fill at issue: nothing may be unanswered. Remote beats may follow unanswered
  // beats of the same target only.
  assign order_ok = (unfilled_cnt_q == '0) || (!local_beat && (last_tgt_q == tgt_q));

  assign tcm_req_valid_o = act_q && (tgt_q == AXIS_TGT_TCM) && room && order_ok;
  assign rb_req_valid_o = act_q && (tgt_q == AXIS_TGT_RB) && room && order_ok;
  assign tcm_fire = tcm_req_valid_o && tcm_req_ready_i;
  assign rb_fire = rb_req_valid_o && rb_req_ready_i;
  assign beat_fire = tcm_fire || rb_fire || (act_q && local_beat && room && order_ok);

  always_comb begin
    tcm_req_o = '0;
    tcm_req_o.master = TCM_MST_EXT;
    tcm_req_o.hart = CtrlHartId;
    tcm_req_o.addr = {addr_q[AddrW-1:2], 2'b00};
    tcm_req_o.op = TCM_OP_READ;
    tcm_req_o.amo = AMO_SWAP;
    tcm_req_o.be = addr_q[2] ? 8'hF0 : 8'h0F;
    tcm_req_o.wdata = '0;
    tcm_req_o.tag = TcmTagW'(alloc_ptr_q);
  end

  always_comb begin
    rb_req_o = '0;
    rb_req_o.master = RB_MST_EXT;
    rb_req_o.hart = CtrlHartId;
    rb_req_o.addr = {addr_q[AddrW-1:2], 2'b00};
    rb_req_o.write = 1'b0;
    rb_req_o.strb = 4'hF;
    rb_req_o.wdata = '0;
  end

  // Fill data: TCM response (half selected by the beat's lane), register-bus response, or the
  // local answer in the cycle the local beat issues.
  always_comb begin
    fill = 1'b1;
    fill_data = '0;
    fill_resp = AXI_RESP_OKAY;
    fill_cause = AXIS_ERR_NONE;
    if (tcm_rsp_valid_i) begin
      fill_data  = lane_q[fill_ptr_q] ? tcm_rsp_i.rdata[63:32] : tcm_rsp_i.rdata[31:0];
      fill_resp  = (tcm_rsp_i.error || tcm_rsp_i.poison) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      fill_cause = tcm_err_cause(tcm_rsp_i.error);
    end else if (rb_rsp_valid_i) begin
      fill_data  = rb_rsp_i.rdata;
      fill_resp  = rb_rsp_i.error ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      fill_cause = AXIS_ERR_RB;
    end else if (beat_fire && (tgt_q == AXIS_TGT_OWN)) begin
      if (addr_q[RegBlockBits-1:2] == AXIS_BOOT_CTRL[RegBlockBits-1:2]) begin
        fill_data = own_rdata_i;
      end else begin
        fill_resp  = AXI_RESP_SLVERR;
        fill_cause = AXIS_ERR_OWN_OFF;
      end
    end else if (beat_fire && (tgt_q == AXIS_TGT_DECERR)) begin
      fill_resp = AXI_RESP_DECERR;
    end else begin
      fill = 1'b0;
    end
  end

  assign r_pop = s_r_valid_o && s_r_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filled_q <= '0;
      alloc_ptr_q <= '0;
      fill_ptr_q <= '0;
      rd_ptr_q <= '0;
      resv_cnt_q <= '0;
      unfilled_cnt_q <= '0;
      last_tgt_q <= AXIS_TGT_TCM;
    end else begin
      if (beat_fire) begin
        alloc_ptr_q <= alloc_ptr_q + 1'b1;
        last_tgt_q  <= tgt_q;
      end
      if (fill) begin
        fill_ptr_q <= fill_ptr_q + 1'b1;
        filled_q[fill_ptr_q] <= 1'b1;
      end
      if (r_pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
        filled_q[rd_ptr_q] <= 1'b0;
      end
      resv_cnt_q <= resv_cnt_q + CntW'(beat_fire) - CntW'(r_pop);
      unfilled_cnt_q <= unfilled_cnt_q + CntW'(beat_fire && !local_beat) -
                        CntW'(tcm_rsp_valid_i || rb_rsp_valid_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_fire) begin
      last_q[alloc_ptr_q]  <= beat_last;
      rid_q[alloc_ptr_q]   <= id_q;
      lane_q[alloc_ptr_q]  <= addr_q[2];
      baddr_q[alloc_ptr_q] <= addr_q;
    end
    if (fill) begin
      data_q[fill_ptr_q] <= fill_data;
      resp_q[fill_ptr_q] <= fill_resp;
    end
  end

  assign s_r_valid_o = filled_q[rd_ptr_q];
  assign s_r_o = '{
          id: rid_q[rd_ptr_q],
          data: data_q[rd_ptr_q],
          resp: resp_q[rd_ptr_q],
          last: last_q[rd_ptr_q]
      };

  // ---------------------------------------------------------------------------------------------
  // Error event: the first SLVERR beat of each burst. A local beat fills in its issue cycle, so
  // its address, ID and last flag come from the burst registers instead of the entry.
  // ---------------------------------------------------------------------------------------------
  logic                fill_local;
  logic                fill_last;
  logic                ev_fire;
  logic                burst_logged_q;  // an event was raised for the filling burst
  addr_t               fill_addr;
  logic  [AxiSIdW-1:0] fill_id;

  assign fill_local = fill && !tcm_rsp_valid_i && !rb_rsp_valid_i;
  assign fill_last = fill_local ? beat_last : last_q[fill_ptr_q];
  assign fill_addr = fill_local ? addr_q : baddr_q[fill_ptr_q];
  assign fill_id = fill_local ? id_q : rid_q[fill_ptr_q];
  assign ev_fire = fill && (fill_resp == AXI_RESP_SLVERR) && !burst_logged_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_logged_q <= 1'b0;
    end else if (fill) begin
      burst_logged_q <= !fill_last && (burst_logged_q || ev_fire);
    end
  end

  always_comb begin
    ev_o = '0;
    if (ev_fire) begin
      ev_o = axis_err_event(fill_cause, 1'b0, fill_id, fill_addr);
    end
  end

  // Unused: the prot field, upper length bits beyond wrap lengths, the TCM tag and sc flag.
  logic unused_rd;
  assign unused_rd = ^{ar.prot, ar.size[2], ar_count, tcm_rsp_i.tag, tcm_rsp_i.sc_fail};

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  `IDSCP_ASSERT_HANDSHAKE(a_ar_hs, s_ar_valid_i, s_ar_ready_o, s_ar_i, clk_i, rst_ni)
  `IDSCP_ASSERT_HANDSHAKE(a_r_hs, s_r_valid_o, s_r_ready_i, s_r_o, clk_i, rst_ni)
  `IDSCP_ASSERT_HANDSHAKE(a_tcm_hs, tcm_req_valid_o, tcm_req_ready_i, tcm_req_o, clk_i, rst_ni)
  `IDSCP_ASSERT_HANDSHAKE(a_rb_hs, rb_req_valid_o, rb_req_ready_i, rb_req_o, clk_i, rst_ni)
  // A WRAP burst starts at an address aligned to its transfer size.
  logic ar_addr_aligned;
  assign ar_addr_aligned = (s_ar_i.addr & ((32'd1 << s_ar_i.size) - 1)) == '0;
  `IDSCP_ASSERT_IMPLY(a_ar_size, s_ar_valid_i, s_ar_i.size <= 3'd2, clk_i, rst_ni)
  `IDSCP_ASSERT_IMPLY(a_ar_wrap, s_ar_valid_i && (s_ar_i.burst == AXI_BURST_WRAP),
                      (s_ar_i.len inside {8'd1, 8'd3, 8'd7, 8'd15}) && ar_addr_aligned, clk_i,
                      rst_ni)
  // An INCR burst stays inside its 4 KB page (the address adder is 12 bits wide).
  `IDSCP_ASSERT_IMPLY(
      a_ar_page, s_ar_valid_i && (s_ar_i.burst == AXI_BURST_INCR),
      (((32'(s_ar_i.addr[11:0]) >> s_ar_i.size) + 32'(s_ar_i.len)) << s_ar_i.size) < 32'h1000,
      clk_i, rst_ni)
  `IDSCP_ASSERT_IMPLY(a_ar_burst, s_ar_valid_i, s_ar_i.burst != 2'b11, clk_i, rst_ni)
  // Responses arrive only for unanswered beats, one target at a time, in allocation order.
  `IDSCP_ASSERT_IMPLY(a_rsp_expected, tcm_rsp_valid_i || rb_rsp_valid_i, unfilled_cnt_q != '0,
                      clk_i, rst_ni)
  `IDSCP_ASSERT(a_one_rsp, !(tcm_rsp_valid_i && rb_rsp_valid_i), clk_i, rst_ni)
  `IDSCP_ASSERT_IMPLY(a_tcm_tag, tcm_rsp_valid_i, tcm_rsp_i.tag == TcmTagW'(fill_ptr_q), clk_i,
                      rst_ni)
  `IDSCP_ASSERT_IMPLY(a_fill_free, fill, !filled_q[fill_ptr_q], clk_i, rst_ni)
  `IDSCP_ASSERT(a_resv_bound, resv_cnt_q <= CntW'(RDepth), clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(a_r_valid_known, s_r_valid_o, clk_i, rst_ni)

endmodule
