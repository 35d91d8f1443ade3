// idscp_tcm_port: one TCM port of the subsystem (responder side of the TCM interface).
// Decodes the request in parallel with the arbitration: target RAM (ITCM, DTCM bank 0 or 1) or an
// error answer, the lane view of data and byte enables, read/write/read-modify-write lane flags,
// the firewall (compute ports) and the SC reservation check. ready is the grant of the target
// RAM's arbiter, or valid for an error answer; nothing is granted before init_done_i.
// Response: the target RAM's corrected result of cycle g+1 is registered; rsp_valid_o is high in
// g+2 from a flop. Raw copy (used by the control core's ports): raw_valid_o in g+1 with the row or
// word as read (lane-aligned like rsp_o.rdata, not corrected) and raw_syn_o, a non-zero syndrome
// in a lane the request enables; unregistered (RAM output and syndrome tree). Error answers have
// no raw copy. Firewall events (compute data port) are registered in g+1.
// Access rights follow the port (parameters), never the request's master field.
`include "idscp_assert.svh"

module idscp_tcm_port #(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain,
    parameter idscp_pkg::tcm_master_e Master = idscp_pkg::TCM_MST_CC,
    parameter bit FetchOnly = 1'b0,
    parameter bit Compute = 1'b0,
    parameter bit Atomics = 1'b0,
    localparam int unsigned NumHarts = Cfg.num_cmp_harts,
    localparam int unsigned DtcmOffW = $clog2(Cfg.dtcm_bytes),
    localparam int unsigned ResvW = DtcmOffW - 2
) (
    input  logic                                                                clk_i,
    input  logic                                                                rst_ni,
    // TCM port
    input  logic                                                                req_valid_i,
    output logic                                                                req_ready_o,
    input  idscp_pkg::tcm_req_t                                                 req_i,
    output logic                                                                rsp_valid_o,
    output idscp_pkg::tcm_rsp_t                                                 rsp_o,
    // Raw copy of the read, cycle g+1
    output logic                                                                raw_valid_o,
    output idscp_pkg::dword_t                                                   raw_rdata_o,
    output logic                                                                raw_syn_o,
    // RAM controllers: ITCM, DTCM bank 0, DTCM bank 1
    output logic                        [idscp_tcm_pkg::NumRams-1:0]            ram_req_o,
    output idscp_tcm_pkg::tcm_dreq_t                                            dreq_o,
    input  logic                        [idscp_tcm_pkg::NumRams-1:0]            ram_gnt_i,
    input  idscp_tcm_pkg::tcm_ram_rsp_t [idscp_tcm_pkg::NumRams-1:0]            ram_rsp_i,
    input  logic                                                                init_done_i,
    // Private DTCM window [base, limit)
    input  logic                        [              DtcmOffW-1:0]            fw_base_i,
    input  logic                        [                DtcmOffW:0]            fw_limit_i,
    // Reservations of the compute harts
    input  logic                        [              NumHarts-1:0]            resv_valid_i,
    input  logic                        [              NumHarts-1:0][ResvW-1:0] resv_addr_i,
    // Firewall event, cycle after the grant
    output idscp_pkg::err_event_t                                               fw_err_o
);

  import idscp_pkg::*;
  import idscp_tcm_pkg::*;

  localparam int unsigned ItcmOffW = $clog2(Cfg.itcm_bytes);

  `IDSCP_STATIC_ASSERT(gen_cfg_check, idscp_cfg_pkg::cfg_check(Cfg), "illegal configuration")
  `IDSCP_STATIC_ASSERT(gen_atomics_check, !Atomics || (Compute && !FetchOnly),
                       "atomics only on the compute data port")

  // ---------------------------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------------------------
  logic itcm_ok;
  logic dtcm_ok;
  logic bank;
  logic op_rd;
  logic op_wr;
  logic op_amo;
  logic op_lr;
  logic op_sc;
  logic op_bad;
  logic op_atomic;
  logic op_store;
  logic dec_err;
  logic fw_itcm;
  logic fw_dtcm;
  logic in_window;
  logic sc_match;
  tcm_tgt_e tgt;

  // Region and range: offsets at or beyond the configured size are errors.
  always_comb begin
    itcm_ok = (req_i.addr[AddrW-1:TcmWindowBits] == ItcmBase[AddrW-1:TcmWindowBits]) &&
        ((req_i.addr[TcmWindowBits-1:0] >> ItcmOffW) == '0);
    dtcm_ok = (req_i.addr[AddrW-1:TcmWindowBits] == DtcmBase[AddrW-1:TcmWindowBits]) &&
        ((req_i.addr[TcmWindowBits-1:0] >> DtcmOffW) == '0);
    bank = req_i.addr[DtcmOffW-1];
  end

  always_comb begin
    op_rd  = 1'b0;
    op_wr  = 1'b0;
    op_amo = 1'b0;
    op_lr  = 1'b0;
    op_sc  = 1'b0;
    op_bad = 1'b0;
    case (req_i.op)
      TCM_OP_READ:  op_rd = 1'b1;
      TCM_OP_WRITE: op_wr = 1'b1;
      TCM_OP_AMO:   op_amo = 1'b1;
      TCM_OP_LR:    op_lr = 1'b1;
      TCM_OP_SC:    op_sc = 1'b1;
      default:      op_bad = 1'b1;
    endcase
    op_atomic = op_amo || op_lr || op_sc;
    op_store  = op_wr || op_amo || op_sc;
  end

  // Firewall: compute stores to the ITCM or into the private DTCM window.
  always_comb begin
    in_window = (req_i.addr[DtcmOffW-1:0] >= fw_base_i) &&
        ({1'b0, req_i.addr[DtcmOffW-1:0]} < fw_limit_i);
    fw_itcm = Compute && !FetchOnly && itcm_ok && op_store;
    fw_dtcm = Compute && !FetchOnly && dtcm_ok && op_store && in_window;
  end

  // Requests answered with an error and no RAM access.
  always_comb begin
    dec_err = !(itcm_ok || dtcm_ok) || op_bad || (op_amo && (req_i.amo > AMO_MAXU));
    if (FetchOnly) begin
      dec_err = dec_err || dtcm_ok || !op_rd;
    end
    if (!Atomics) begin
      dec_err = dec_err || op_atomic;
    end
    dec_err = dec_err || (op_atomic && (itcm_ok || (req_i.addr[1:0] != 2'b00))) || fw_itcm;
  end

  always_comb begin
    if (dec_err) begin
      tgt = TGT_ERR;
    end else if (itcm_ok) begin
      tgt = TGT_ITCM;
    end else if (bank) begin
      tgt = TGT_DTCM1;
    end else begin
      tgt = TGT_DTCM0;
    end
  end

  // SC check against the hart's reservation (state up to the previous cycle).
  always_comb begin
    sc_match = 1'b0;
    for (int unsigned h = 0; h < NumHarts; h++) begin
      if (req_i.hart == hart_id_t'(h + 1)) begin
        sc_match = resv_valid_i[h] && (resv_addr_i[h] == req_i.addr[DtcmOffW-1:2]);
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Decoded request: lane view and operation flags
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    logic [MaxLanes-1:0] lanes;
    logic [MaxLanes-1:0] full;
    logic [MaxLanes-1:0] part;
    logic store_ok;
    dreq_o = '0;
    dreq_o.hart = req_i.hart;
    if (itcm_ok) begin
      lanes = 2'b11;
      dreq_o.idx = IdxW'(req_i.addr[ItcmOffW-1:3]);
      for (int unsigned l = 0; l < MaxLanes; l++) begin
        dreq_o.be[l] = req_i.be[LaneBytes*l+:LaneBytes];
        dreq_o.wdata[l] = req_i.wdata[LaneW*l+:LaneW];
      end
    end else begin
      lanes = 2'b01;
      dreq_o.idx = IdxW'(req_i.addr[DtcmOffW-2:2]);
      dreq_o.be[0] = req_i.addr[2] ? req_i.be[7:4] : req_i.be[3:0];
      dreq_o.wdata[0] = req_i.addr[2] ? req_i.wdata[63:32] : req_i.wdata[31:0];
      if (op_atomic) begin
        dreq_o.be[0] = '1;
      end
    end
    for (int unsigned l = 0; l < MaxLanes; l++) begin
      dreq_o.lane_en[l] = lanes[l] && (dreq_o.be[l] != '0);
      full[l] = lanes[l] && (dreq_o.be[l] == '1);
      part[l] = dreq_o.lane_en[l] && !full[l];
    end
    store_ok = !fw_dtcm;
    dreq_o.amo = op_amo && store_ok;
    dreq_o.amo_op = req_i.amo;
    dreq_o.lr = op_lr;
    dreq_o.sc = op_sc;
    dreq_o.sc_ok = sc_match && store_ok;
    dreq_o.fw = fw_dtcm;
    dreq_o.lane_rmw = (op_wr && store_ok) ? part : '0;
    if (op_wr && store_ok) begin
      dreq_o.lane_wr = full;
    end else if (op_sc && dreq_o.sc_ok) begin
      dreq_o.lane_wr = 2'b01;
    end
    if (op_rd || op_lr) begin
      dreq_o.lane_rd = lanes;
    end else if (dreq_o.amo) begin
      dreq_o.lane_rd = 2'b01;
    end else begin
      dreq_o.lane_rd = dreq_o.lane_rmw;
    end
    dreq_o.resv_clr = (dreq_o.lane_wr != '0) || (dreq_o.lane_rmw != '0) || dreq_o.amo;
  end

  // ---------------------------------------------------------------------------------------------
  // Handshake
  // ---------------------------------------------------------------------------------------------
  logic accept;
  logic err_accept;

  always_comb begin
    for (int unsigned t = 0; t < NumRams; t++) begin
      ram_req_o[t] = req_valid_i && init_done_i && (tgt == tcm_tgt_e'(t));
    end
  end

  assign err_accept = req_valid_i && init_done_i && (tgt == TGT_ERR);
  assign req_ready_o = (|ram_gnt_i) || err_accept;
  assign accept = req_valid_i && req_ready_o;

  // ---------------------------------------------------------------------------------------------
  // Response pipeline: stage 1 (target) and the response flops
  // ---------------------------------------------------------------------------------------------
  logic s1_valid_q;
  tcm_tgt_e s1_tgt_q;
  logic [TcmTagW-1:0] s1_tag_q;
  logic s1_sc_q;
  logic rsp_valid_q;
  tcm_rsp_t rsp_q;
  tcm_rsp_t rsp_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q  <= 1'b0;
      rsp_valid_q <= 1'b0;
    end else begin
      s1_valid_q  <= accept;
      rsp_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      s1_tgt_q <= tgt;
      s1_tag_q <= req_i.tag;
      s1_sc_q  <= op_sc;
    end
  end

  always_comb begin
    rsp_d = '0;
    rsp_d.tag = s1_tag_q;
    unique case (s1_tgt_q)
      TGT_ITCM: begin
        rsp_d.rdata   = {ram_rsp_i[TGT_ITCM].rdata[1], ram_rsp_i[TGT_ITCM].rdata[0]};
        rsp_d.poison  = ram_rsp_i[TGT_ITCM].poison;
        rsp_d.error   = ram_rsp_i[TGT_ITCM].error;
        rsp_d.sc_fail = ram_rsp_i[TGT_ITCM].sc_fail;
      end
      TGT_DTCM0, TGT_DTCM1: begin
        rsp_d.rdata   = {2{ram_rsp_i[s1_tgt_q].rdata[0]}};
        rsp_d.poison  = ram_rsp_i[s1_tgt_q].poison;
        rsp_d.error   = ram_rsp_i[s1_tgt_q].error;
        rsp_d.sc_fail = ram_rsp_i[s1_tgt_q].sc_fail;
      end
      default: begin
        rsp_d.error   = 1'b1;
        rsp_d.sc_fail = s1_sc_q;
      end
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      rsp_q <= rsp_d;
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o = rsp_q;

  // Raw copy: the RAM output of g+1 before correction, selected by the stage-1 target flop.
  always_comb begin
    raw_valid_o = 1'b0;
    raw_rdata_o = '0;
    raw_syn_o   = 1'b0;
    unique case (s1_tgt_q)
      TGT_ITCM: begin
        raw_valid_o = s1_valid_q;
        raw_rdata_o = {ram_rsp_i[TGT_ITCM].raw[1], ram_rsp_i[TGT_ITCM].raw[0]};
        raw_syn_o   = ram_rsp_i[TGT_ITCM].syn;
      end
      TGT_DTCM0, TGT_DTCM1: begin
        raw_valid_o = s1_valid_q;
        raw_rdata_o = {2{ram_rsp_i[s1_tgt_q].raw[0]}};
        raw_syn_o   = ram_rsp_i[s1_tgt_q].syn;
      end
      default: ;
    endcase
  end

  // ---------------------------------------------------------------------------------------------
  // Firewall event
  // ---------------------------------------------------------------------------------------------
  if (Compute && !FetchOnly) begin : gen_fw_event
    err_event_t fw_err_q;
    err_event_t fw_err_d;

    always_comb begin
      fw_err_d = '0;
      fw_err_d.valid = accept && (fw_itcm || (fw_dtcm && !dec_err));
      fw_err_d.src = ERR_SRC_FIREWALL;
      fw_err_d.sev = SEV_UNCORRECTED;
      fw_err_d.hart = req_i.hart;
      fw_err_d.addr = req_i.addr;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fw_err_q <= '0;
      end else begin
        fw_err_q <= fw_err_d;
      end
    end

    assign fw_err_o = fw_err_q;
  end else begin : gen_no_fw_event
    assign fw_err_o = '0;
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  `IDSCP_ASSERT_HANDSHAKE(a_req_stable, req_valid_i, req_ready_o, req_i, clk_i, rst_ni)
  `IDSCP_ASSERT_IMPLY(a_master, req_valid_i, req_i.master == Master, clk_i, rst_ni)
  `IDSCP_ASSERT_ONEHOT0(a_gnt_onehot0, ram_gnt_i, clk_i, rst_ni)
  `IDSCP_ASSERT(a_gnt_requested, (ram_gnt_i & ~ram_req_o) == '0, clk_i, rst_ni)
  `IDSCP_ASSERT_IMPLY(a_no_ready_init, !init_done_i, !req_ready_o, clk_i, rst_ni)
  `IDSCP_ASSERT(a_fixed_latency, accept |=> ##1 rsp_valid_o, clk_i, rst_ni)
  `IDSCP_ASSERT(a_rsp_from_grant, rsp_valid_o |-> $past(accept, 2), clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(a_ready_known, req_ready_o, clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(a_rsp_valid_known, rsp_valid_o, clk_i, rst_ni)
  `IDSCP_ASSERT_IMPLY(a_rsp_known, rsp_valid_o, !$isunknown
                      ({rsp_o.poison, rsp_o.error, rsp_o.sc_fail, rsp_o.tag}), clk_i, rst_ni)

endmodule
