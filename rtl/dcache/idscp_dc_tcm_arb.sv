// idscp_dc_tcm_arb: arbiter of the load-store unit's TCM data port.
// Function: requesters are the X-stage TCM load (presented in the cycle of its lookup, op READ,
// all byte enables, tag TcmTagXLoad), the store buffer and the parked slots (atomics). An X load
// that is not granted stays presented (held) until granted and its data is discarded (the load
// parks and replays). An internal requester that was not granted keeps the port (lock). Internal
// requesters that lost to X loads StarveLimit + 1 times in a row win over X. Responses are routed
// by tag: tag 1xxx to the store buffer, TcmTagXLoad to the W stage, any other to the slots.
// Latency: combinational grant (x_gnt_o in X); the hold and lock registers act on the next cycle.
`include "idscp_assert.svh"

module idscp_dc_tcm_arb #(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain,
    parameter int unsigned StarveLimit = 2
) (
    // Clock and reset
    input  logic                clk_i,
    input  logic                rst_ni,
    // X-stage TCM load
    input  logic                x_valid_i,
    input  idscp_pkg::hart_id_t x_hart_i,
    input  idscp_pkg::addr_t    x_addr_i,
    output logic                x_gnt_o,
    // Store buffer and parked slots
    input  logic                sb_valid_i,
    input  idscp_pkg::tcm_req_t sb_req_i,
    output logic                sb_gnt_o,
    input  logic                pk_valid_i,
    input  idscp_pkg::tcm_req_t pk_req_i,
    output logic                pk_gnt_o,
    // TCM data port
    output logic                tcm_req_valid_o,
    input  logic                tcm_req_ready_i,
    output idscp_pkg::tcm_req_t tcm_req_o,
    input  logic                tcm_rsp_valid_i,
    input  idscp_pkg::tcm_rsp_t tcm_rsp_i,
    output logic                rsp_sb_o,
    output logic                rsp_pk_o
);

  import idscp_pkg::*;
  import idscp_dc_pkg::*;

  `IDSCP_STATIC_ASSERT(g_cfg_check, idscp_cfg_pkg::cfg_check(Cfg), "idscp_dc_tcm_arb: bad Cfg")
  `IDSCP_STATIC_ASSERT(g_limit_check, StarveLimit < 4, "idscp_dc_tcm_arb: 2-bit starve counter")

  typedef enum logic [1:0] {
    TSRC_X    = 2'd0,
    TSRC_HOLD = 2'd1,
    TSRC_SB   = 2'd2,
    TSRC_PARK = 2'd3
  } tcm_src_e;

  logic           hold_q;
  tcm_req_t       hold_req_q;
  logic           lock_q;
  tcm_src_e       lock_src_q;
  logic     [1:0] starve_q;
  tcm_src_e       tsrc;
  logic           tvalid;
  tcm_req_t       x_req;
  logic           int_req;

  assign int_req = sb_valid_i || pk_valid_i;

  always_comb begin
    x_req = '0;
    x_req.master = TCM_MST_CMP;
    x_req.hart = x_hart_i;
    x_req.addr = x_addr_i;
    x_req.op = TCM_OP_READ;
    x_req.amo = AMO_SWAP;
    x_req.be = 8'hFF;
    x_req.tag = TcmTagXLoad;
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
    end else if (x_valid_i && !(int_req && (starve_q == 2'(StarveLimit)))) begin
      tsrc   = TSRC_X;
      tvalid = 1'b1;
    end else if (sb_valid_i) begin
      tsrc   = TSRC_SB;
      tvalid = 1'b1;
    end else if (pk_valid_i) begin
      tsrc   = TSRC_PARK;
      tvalid = 1'b1;
    end
  end

  always_comb begin
    case (tsrc)
      TSRC_HOLD: tcm_req_o = hold_req_q;
      TSRC_SB:   tcm_req_o = sb_req_i;
      TSRC_PARK: tcm_req_o = pk_req_i;
      default:   tcm_req_o = x_req;
    endcase
  end
  assign tcm_req_valid_o = tvalid;
  assign x_gnt_o = tvalid && (tsrc == TSRC_X) && tcm_req_ready_i;
  assign sb_gnt_o = tvalid && (tsrc == TSRC_SB) && tcm_req_ready_i;
  assign pk_gnt_o = tvalid && (tsrc == TSRC_PARK) && tcm_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
      lock_q <= 1'b0;
      lock_src_q <= TSRC_SB;
      starve_q <= '0;
    end else begin
      hold_q <= tvalid && !tcm_req_ready_i && ((tsrc == TSRC_X) || (tsrc == TSRC_HOLD));
      lock_q <= tvalid && !tcm_req_ready_i && ((tsrc == TSRC_SB) || (tsrc == TSRC_PARK));
      lock_src_q <= tsrc;
      if (int_req && tvalid && (tsrc == TSRC_X)) begin
        starve_q <= (starve_q == 2'(StarveLimit)) ? starve_q : starve_q + 1'b1;
      end else if (sb_gnt_o || pk_gnt_o || !int_req) begin
        starve_q <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (tvalid && (tsrc == TSRC_X)) begin
      hold_req_q <= x_req;
    end
  end

  assign rsp_sb_o = tcm_rsp_valid_i && tcm_rsp_i.tag[TcmTagSbBit];
  assign rsp_pk_o = tcm_rsp_valid_i && !tcm_rsp_i.tag[TcmTagSbBit]
                    && (tcm_rsp_i.tag != TcmTagXLoad);

  `IDSCP_ASSERT_HANDSHAKE(a_tcm_hs, tcm_req_valid_o, tcm_req_ready_i, tcm_req_o, clk_i, rst_ni)
  `IDSCP_ASSERT_ONEHOT0(a_gnt_onehot, {x_gnt_o, sb_gnt_o, pk_gnt_o}, clk_i, rst_ni)

endmodule
