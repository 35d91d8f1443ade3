// idscp_fv_axim_starve: formal wrapper of idscp_axim_top (the AXI manager) for its top-level
// arbiter u_top_arb (idscp_starve_arb over control-core fetch, control-core data and the group of
// the other five sources). Free inputs: reset, every request valid and payload, the segment-table
// register bus, every AXI input. Assumed: the trace starts in reset; the two control-core sources
// present the IDs that the control core drives (hart 0, epoch 0, tag 0: its fetch and load-store
// units set no other value), so each has one AXI ID and, by the same-ID rule, at most one
// transaction in flight; an R or B with a control-core source in its ID follows AXI4: it carries
// that source's ID, comes in a cycle after an AR (R) or AW (B) handshake of the ID that has not
// had its final response yet, and an R beat of those single-beat reads has RLAST; the XTAB retire
// command is not written (its precondition, a path to the subordinates reset by the SoC, is not
// modelled). Every other input is free in every cycle: requests may be withdrawn, the other
// sources' responses may carry any ID at any time, TIMEOUT may be written at any time.
// Cfg: the shipped configuration selected by Bringup.
//   NoStarvedFlag   the arbiter never sets a starved flag; its cover point CoverStarvedGrant
//                   (starved_any && gnt_o != 0) is therefore unreachable
//   GrpWaitBound    (lemma) the group's wait counter stays at 2 or below: the group waits only in
//                   a cycle in which a control-core source is accepted, and a source accepted in
//                   cycle t holds its ID (a busy slot, the timed-out ID table or a held slot)
//                   until at least t + 3, so no three consecutive cycles accept a control-core
//                   source
//   CcdWaitBound    (lemma) control-core data's wait counter stays at 1 or below: it waits only
//                   in a cycle in which control-core fetch is accepted, never two in a row
// Lemmas per control-core source (its ID I), for the induction: the source's transaction is in
// flight when it is in the issue register, in the AR or AW slice, or handshaken on AXI without
// its final response (the wrapper's count).
//   CcInflightOne   at most one transaction of the source is in flight
//   CcInflightHeld  while one is in flight, a busy slot with ID I still owes its response, or the
//                   timed-out ID table holds I (so the same-ID check blocks the source)
//   CcRspRegistered a registered R or B with ID I (the cycle after its arrival) leaves nothing in
//                   flight
//   ArSliceCount, AwSliceCount  the AXI request slices hold at most their depth (2) and their
//                   pointers follow the count
`include "idscp_fv.svh"

module idscp_fv_axim_starve #(
    parameter bit Bringup = 1'b0
) (
    input logic                                               clk_i,
    input logic                                               rst_ni,
    input logic                   [idscp_pkg::NumMemSrcs-1:0] req_valid_i,
    input idscp_pkg::mem_req_t    [idscp_pkg::NumMemSrcs-1:0] req_i,
    input logic                                               rb_req_valid_i,
    input idscp_pkg::rb_req_t                                 rb_req_i,
    input logic                                               m_aw_ready_i,
    input logic                                               m_w_ready_i,
    input logic                                               m_b_valid_i,
    input idscp_axi_pkg::axim_b_t                             m_b_i,
    input logic                                               m_ar_ready_i,
    input logic                                               m_r_valid_i,
    input idscp_axi_pkg::axim_r_t                             m_r_i
);

  localparam idscp_cfg_pkg::cfg_t Cfg =
      Bringup ? idscp_cfg_pkg::CfgBringupMin : idscp_cfg_pkg::CfgServerMain;

  logic                    [ idscp_pkg::NumMemSrcs-1:0] req_ready;
  logic                    [ idscp_pkg::NumMemSrcs-1:0] rsp_valid;
  idscp_pkg::mem_rsp_t     [ idscp_pkg::NumMemSrcs-1:0] rsp;
  logic                                                 rb_req_ready;
  logic                                                 rb_rsp_valid;
  idscp_pkg::rb_rsp_t                                   rb_rsp;
  idscp_pkg::seg_attr_t    [idscp_pkg::NumSegments-1:0] seg_attr;
  logic                                                 m_aw_valid;
  idscp_axi_pkg::axim_ax_t                              m_aw;
  logic                                                 m_w_valid;
  idscp_axi_pkg::axim_w_t                               m_w;
  logic                                                 m_b_ready;
  logic                                                 m_ar_valid;
  idscp_axi_pkg::axim_ax_t                              m_ar;
  logic                                                 m_r_ready;
  idscp_pkg::err_event_t                                err;

  idscp_axim_top #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .req_valid_i   (req_valid_i),
      .req_ready_o   (req_ready),
      .req_i         (req_i),
      .rsp_valid_o   (rsp_valid),
      .rsp_o         (rsp),
      .rb_req_valid_i(rb_req_valid_i),
      .rb_req_ready_o(rb_req_ready),
      .rb_req_i      (rb_req_i),
      .rb_rsp_valid_o(rb_rsp_valid),
      .rb_rsp_o      (rb_rsp),
      .seg_attr_o    (seg_attr),
      .m_aw_valid_o  (m_aw_valid),
      .m_aw_ready_i  (m_aw_ready_i),
      .m_aw_o        (m_aw),
      .m_w_valid_o   (m_w_valid),
      .m_w_ready_i   (m_w_ready_i),
      .m_w_o         (m_w),
      .m_b_valid_i   (m_b_valid_i),
      .m_b_ready_o   (m_b_ready),
      .m_b_i         (m_b_i),
      .m_ar_valid_o  (m_ar_valid),
      .m_ar_ready_i  (m_ar_ready_i),
      .m_ar_o        (m_ar),
      .m_r_valid_i   (m_r_valid_i),
      .m_r_ready_o   (m_r_ready),
      .m_r_i         (m_r_i),
      .err_o         (err)
  );

  `FV_RESET_FIRST

  // The control core's IDs: its fetch and load-store units leave hart, epoch and tag at zero.
  logic cc_fetch_id0;
  logic cc_data_id0;
  idscp_pkg::mem_req_t cc_fetch_req;
  idscp_pkg::mem_req_t cc_data_req;
  assign cc_fetch_req = req_i[idscp_pkg::MEM_SRC_CC_I];
  assign cc_data_req = req_i[idscp_pkg::MEM_SRC_CC_D];
  assign cc_fetch_id0 = (cc_fetch_req.hart == '0) && (cc_fetch_req.epoch == '0) &&
      (cc_fetch_req.tag == '0);
  assign cc_data_id0 = (cc_data_req.hart == '0) && (cc_data_req.epoch == '0) &&
      (cc_data_req.tag == '0);
  `FV_ASSUME(CcFetchId, cc_fetch_id0)
  `FV_ASSUME(CcDataId, cc_data_id0)

  // AXI4 for the control-core IDs: responses only to handshaken requests without their final
  // response (counted per source and direction, from earlier cycles).
  localparam int unsigned NumCc = 2;
  localparam int unsigned OutW = 3;
  localparam int unsigned SrcLo = idscp_pkg::AxiIdW - 3;
  logic [NumCc-1:0][OutW-1:0] rd_out_q;
  logic [NumCc-1:0][OutW-1:0] wr_out_q;

  function automatic logic [idscp_pkg::AxiIdW-1:0] cc_id(int unsigned s);
    return {3'(s), {(idscp_pkg::AxiIdW - 3) {1'b0}}};
  endfunction

  for (genvar s = 0; s < NumCc; s++) begin : g_cc_axi
    logic ar_hs;
    logic aw_hs;
    logic r_fin;
    logic b_fin;
    assign ar_hs = m_ar_valid && m_ar_ready_i && (m_ar.id == cc_id(s));
    assign aw_hs = m_aw_valid && m_aw_ready_i && (m_aw.id == cc_id(s));
    assign r_fin = m_r_valid_i && (m_r_i.id[idscp_pkg::AxiIdW-1:SrcLo] == 3'(s));
    assign b_fin = m_b_valid_i && (m_b_i.id[idscp_pkg::AxiIdW-1:SrcLo] == 3'(s));
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_out_q[s] <= '0;
        wr_out_q[s] <= '0;
      end else begin
        rd_out_q[s] <= rd_out_q[s] + OutW'(ar_hs) - OutW'(r_fin);
        wr_out_q[s] <= wr_out_q[s] + OutW'(aw_hs) - OutW'(b_fin);
      end
    end
    `FV_ASSUME(CcRLegal, !r_fin || ((rd_out_q[s] != '0) && (m_r_i.id == cc_id(s)) && m_r_i.last))
    `FV_ASSUME(CcBLegal, !b_fin || ((wr_out_q[s] != '0) && (m_b_i.id == cc_id(s))))
  end

  // The AR and AW slices (idscp_fifo, proved in dv/formal/fifo) as lemmas: count within the
  // depth, write pointer = read pointer + count (mod depth).
  logic ar_slice_ok;
  logic aw_slice_ok;
  assign ar_slice_ok = (u_dut.u_ar_slice.count_q <= 2) &&
      (u_dut.u_ar_slice.wr_ptr_q == 1'(u_dut.u_ar_slice.rd_ptr_q + u_dut.u_ar_slice.count_q));
  assign aw_slice_ok = (u_dut.u_aw_slice.count_q <= 2) &&
      (u_dut.u_aw_slice.wr_ptr_q == 1'(u_dut.u_aw_slice.rd_ptr_q + u_dut.u_aw_slice.count_q));
  `FV_ASSERT(ArSliceCount, ar_slice_ok)
  `FV_ASSERT(AwSliceCount, aw_slice_ok)

  // In-flight transactions of each control-core source.
  localparam int unsigned SliceDepth = 2;
  localparam int unsigned NumSlots = Cfg.axi_outstanding;

  for (genvar s = 0; s < NumCc; s++) begin : g_cc_lemma
    logic [ 2:0] in_ar;
    logic [ 2:0] in_aw;
    logic        in_iss;
    logic        slot_owed;
    logic        in_xtab;
    logic [31:0] inflight;
    always_comb begin
      in_ar = '0;
      in_aw = '0;
      for (int unsigned k = 0; k < SliceDepth; k++) begin
        int unsigned ar_age;
        int unsigned aw_age;
        idscp_axi_pkg::axim_ax_t ar_e;
        idscp_axi_pkg::axim_ax_t aw_e;
        ar_age = (k + SliceDepth - 32'(u_dut.u_ar_slice.rd_ptr_q)) % SliceDepth;
        aw_age = (k + SliceDepth - 32'(u_dut.u_aw_slice.rd_ptr_q)) % SliceDepth;
        ar_e   = u_dut.u_ar_slice.mem_q[k];
        aw_e   = u_dut.u_aw_slice.mem_q[k];
        if (ar_age < 32'(u_dut.u_ar_slice.count_q) && ar_e.id == cc_id(s)) in_ar = in_ar + 1'b1;
        if (aw_age < 32'(u_dut.u_aw_slice.count_q) && aw_e.id == cc_id(s)) in_aw = in_aw + 1'b1;
      end
    end
    assign in_iss = u_dut.iss_valid_q && (32'(u_dut.iss_q.src) == s);
    always_comb begin
      slot_owed = 1'b0;
      for (int unsigned k = 0; k < NumSlots; k++) begin
        if (u_dut.u_txn.busy_q[k] && u_dut.u_txn.owed_q[k] && (u_dut.u_txn.id_q[k] == cc_id(s)))
          slot_owed = 1'b1;
      end
      in_xtab = 1'b0;
      for (int unsigned e = 0; e < NumSlots; e++) begin
        if (u_dut.u_txn.u_xtab.valid_q[e] && (u_dut.u_txn.u_xtab.id_q[e] == cc_id(s)))
          in_xtab = 1'b1;
      end
    end
    assign inflight = 32'(in_iss) + 32'(in_ar) + 32'(in_aw) + 32'(rd_out_q[s]) + 32'(wr_out_q[s]);
    `FV_ASSERT(CcInflightOne, inflight <= 32'd1)
    `FV_ASSERT(CcInflightHeld, (inflight == '0) || slot_owed || in_xtab)
    logic rsp_reg;
    assign rsp_reg = (u_dut.u_txn.r_valid_q && (u_dut.u_txn.r_q.id == cc_id(
        s
    ))) || (u_dut.u_txn.b_valid_q && (u_dut.u_txn.b_q.id == cc_id(
        s
    )));
    `FV_ASSERT(CcRspRegistered, !rsp_reg || (inflight == '0))
  end

  logic retire_write;
  assign retire_write = rb_req_valid_i && rb_req_i.write && rb_req_i.strb[0] &&
      rb_req_i.wdata[0] && (rb_req_i.addr[11:2] == idscp_regmap_pkg::SEG_XTAB[11:2]);
  `FV_ASSUME(NoRetire, !retire_write)

  `FV_ASSERT(NoStarvedFlag, u_dut.u_top_arb.starved_q == '0)
  `FV_ASSERT(GrpWaitBound, u_dut.u_top_arb.cnt_q[2] <= 2)
  `FV_ASSERT(CcdWaitBound, u_dut.u_top_arb.cnt_q[1] <= 1)

endmodule
