// idscp_dc_tcm_arb: arbiter and output register of the load-store unit's TCM data port.
// Function: requesters are the X-stage TCM load (op READ, all byte enables, tag TcmTagXLoad), the
// store buffer and the parked slots (atomics). One of them is loaded into the port's output
// register when the register is empty or accepted in this cycle; the register presents valid and
// payload from flops until the TCM accepts (a loaded request is never withdrawn). X loads win,
// except that internal requesters that lost to X loads StarveLimit + 1 times in a row go first.
// An X load is loaded only while no other X load of its hart is in flight; a FIFO holds the harts
// of the X loads in flight (the TCM answers in grant order) and routes every TcmTagXLoad response
// to its hart (xrsp_*). Responses with tag 1xxx go to the store buffer, the others to the slots.
// Latency: a request loaded in cycle t is presented from t+1 and answered two cycles after the
// TCM accepts it; x_gnt_o, sb_gnt_o and pk_gnt_o mean "loaded" and depend on tcm_req_ready_i
// only as a load enable (no path from the requests to the port outputs).
`include "idscp_assert.svh"

module idscp_dc_tcm_arb #(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain,
    parameter int unsigned StarveLimit = 2,
    localparam int unsigned N = Cfg.num_cmp_harts,
    localparam int unsigned HIdxW = (N > 1) ? $clog2(N) : 1
) (
    // Clock and reset
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // X-stage TCM load
    input  logic                            x_valid_i,
    input  idscp_pkg::hart_id_t             x_hart_i,
    input  idscp_pkg::addr_t                x_addr_i,
    output logic                            x_gnt_o,
    output logic                [    N-1:0] x_busy_o,
    // Store buffer and parked slots
    input  logic                            sb_valid_i,
    input  idscp_pkg::tcm_req_t             sb_req_i,
    output logic                            sb_gnt_o,
    input  logic                            pk_valid_i,
    input  idscp_pkg::tcm_req_t             pk_req_i,
    output logic                            pk_gnt_o,
    // TCM data port
    output logic                            tcm_req_valid_o,
    input  logic                            tcm_req_ready_i,
    output idscp_pkg::tcm_req_t             tcm_req_o,
    input  logic                            tcm_rsp_valid_i,
    input  idscp_pkg::tcm_rsp_t             tcm_rsp_i,
    // Response routing: store buffer, slots, X load of hart xrsp_idx_o
    output logic                            rsp_sb_o,
    output logic                            rsp_pk_o,
    output logic                            xrsp_valid_o,
    output logic                [HIdxW-1:0] xrsp_idx_o
);

  import idscp_pkg::*;
  import idscp_dc_pkg::*;

  `IDSCP_STATIC_ASSERT(g_cfg_check, idscp_cfg_pkg::cfg_check(Cfg), "idscp_dc_tcm_arb: bad Cfg")
  `IDSCP_STATIC_ASSERT(g_limit_check, StarveLimit < 4, "idscp_dc_tcm_arb: 2-bit starve counter")

  logic                 out_valid_q;
  tcm_req_t             out_req_q;
  logic     [      1:0] starve_q;
  logic     [    N-1:0] x_busy_q;
  logic     [HIdxW-1:0] x_hidx;
  logic                 x_cand;
  logic                 x_first;
  logic                 int_req;
  logic                 load_ok;
  tcm_req_t             x_req;

  assign x_hidx   = HIdxW'(x_hart_i - 1'b1);
  assign x_cand   = x_valid_i && !x_busy_q[x_hidx];
  assign int_req  = sb_valid_i || pk_valid_i;
  assign x_first  = x_cand && !(int_req && (starve_q == 2'(StarveLimit)));
  assign load_ok  = !out_valid_q || tcm_req_ready_i;

  assign x_gnt_o  = load_ok && x_first;
  assign sb_gnt_o = load_ok && !x_first && sb_valid_i;
  assign pk_gnt_o = load_ok && !x_first && !sb_valid_i && pk_valid_i;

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

  // ---------------------------------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      starve_q <= '0;
    end else begin
      if (load_ok) begin
        out_valid_q <= x_gnt_o || sb_gnt_o || pk_gnt_o;
      end
      if (int_req && x_gnt_o) begin
        starve_q <= (starve_q == 2'(StarveLimit)) ? starve_q : starve_q + 1'b1;
      end else if (sb_gnt_o || pk_gnt_o || !int_req) begin
        starve_q <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (x_gnt_o) begin
      out_req_q <= x_req;
    end else if (sb_gnt_o) begin
      out_req_q <= sb_req_i;
    end else if (pk_gnt_o) begin
      out_req_q <= pk_req_i;
    end
  end

  assign tcm_req_valid_o = out_valid_q;
  assign tcm_req_o = out_req_q;

  // ---------------------------------------------------------------------------------------------
  // X loads in flight: one per hart, harts in grant order
  // ---------------------------------------------------------------------------------------------
  logic fifo_in_ready;
  logic fifo_out_valid;

  idscp_fifo #(
      .Width(HIdxW),
      .Depth(N)
  ) u_xload_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (x_gnt_o),
      .in_ready_o (fifo_in_ready),
      .in_data_i  (x_hidx),
      .out_valid_o(fifo_out_valid),
      .out_ready_i(xrsp_valid_o),
      .out_data_o (xrsp_idx_o),
      .count_o    ()
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x_busy_q <= '0;
    end else begin
      for (int unsigned h = 0; h < N; h++) begin
        if (x_gnt_o && (x_hidx == HIdxW'(h))) begin
          x_busy_q[h] <= 1'b1;
        end else if (xrsp_valid_o && (xrsp_idx_o == HIdxW'(h))) begin
          x_busy_q[h] <= 1'b0;
        end
      end
    end
  end
  assign x_busy_o = x_busy_q;

  assign rsp_sb_o = tcm_rsp_valid_i && tcm_rsp_i.tag[TcmTagSbBit];
  assign xrsp_valid_o = tcm_rsp_valid_i && (tcm_rsp_i.tag == TcmTagXLoad);
  assign rsp_pk_o = tcm_rsp_valid_i && !tcm_rsp_i.tag[TcmTagSbBit]
                    && (tcm_rsp_i.tag != TcmTagXLoad);

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  `IDSCP_ASSERT_HANDSHAKE(a_tcm_hs, tcm_req_valid_o, tcm_req_ready_i, tcm_req_o, clk_i, rst_ni)
  `IDSCP_ASSERT_ONEHOT0(a_gnt_onehot, {x_gnt_o, sb_gnt_o, pk_gnt_o}, clk_i, rst_ni)
  `IDSCP_ASSERT(a_xload_room, x_gnt_o |-> fifo_in_ready, clk_i, rst_ni)
  `IDSCP_ASSERT(a_xload_rsp_owner, xrsp_valid_o |-> fifo_out_valid, clk_i, rst_ni)
  `IDSCP_ASSERT(a_xload_busy, xrsp_valid_o |-> x_busy_q[xrsp_idx_o], clk_i, rst_ni)

endmodule
