// idscp_tcm_port_mux: merges several TCM requester ports of one master class into one port.
// Round-robin among the requesters; a request is forwarded combinationally and granted when the
// downstream port grants it. A request that waits for the downstream grant keeps the merged port
// (the arbiter sees only that requester until it is granted), so the merged request stays stable
// as the valid/ready rule requires. Because the TCM answers every grant exactly TcmRspLatency
// cycles later and never back-pressures, the response is routed back by a shift register of the
// granted requester index: no tag is consumed and no buffering is needed.
// Latency: zero added cycles on the request path and on the response path.
`include "idscp_assert.svh"

module idscp_tcm_port_mux #(
    parameter int unsigned NumPorts = 2
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    // Requester side
    input  logic                [NumPorts-1:0] req_valid_i,
    output logic                [NumPorts-1:0] req_ready_o,
    input  idscp_pkg::tcm_req_t [NumPorts-1:0] req_i,
    output logic                [NumPorts-1:0] rsp_valid_o,
    output idscp_pkg::tcm_rsp_t                rsp_o,
    // Merged port towards the TCM subsystem
    output logic                               out_req_valid_o,
    input  logic                               out_req_ready_i,
    output idscp_pkg::tcm_req_t                out_req_o,
    input  logic                               out_rsp_valid_i,
    input  idscp_pkg::tcm_rsp_t                out_rsp_i
);

  import idscp_pkg::*;

  localparam int unsigned IdxW = (NumPorts > 1) ? $clog2(NumPorts) : 1;

  `IDSCP_STATIC_ASSERT(gen_ports_check, NumPorts >= 1, "at least one port")

  logic [NumPorts-1:0] gnt;
  logic [IdxW-1:0] gnt_idx;
  logic granted;
  logic [NumPorts-1:0] arb_req;
  logic waiting;
  logic waiting_q;
  logic [NumPorts-1:0] waiting_gnt_q;

  // A request presented and not granted holds the arbitration in the next cycle.
  assign arb_req = waiting_q ? (req_valid_i & waiting_gnt_q) : req_valid_i;
  assign waiting = out_req_valid_o && !out_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_waiting_q
    if (!rst_ni) begin
      waiting_q <= 1'b0;
      waiting_gnt_q <= '0;
    end else begin
      waiting_q <= waiting;
      if (waiting) begin
        waiting_gnt_q <= gnt;
      end
    end
  end

  idscp_rr_arb #(
      .N(NumPorts)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (arb_req),
      .advance_i(granted),
      .gnt_o    (gnt),
      .gnt_idx_o(gnt_idx)
  );

  assign out_req_valid_o = |arb_req;
  assign out_req_o = req_i[gnt_idx];
  assign granted = out_req_valid_o && out_req_ready_i;
  assign req_ready_o = gnt & {NumPorts{out_req_ready_i}};

  // Response routing: index of the requester granted TcmRspLatency cycles ago.
  logic [TcmRspLatency-1:0] pipe_valid_q;
  logic [TcmRspLatency-1:0][IdxW-1:0] pipe_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_pipe_q
    if (!rst_ni) begin
      pipe_valid_q <= '0;
      pipe_idx_q   <= '0;
    end else begin
      pipe_valid_q[0] <= granted;
      pipe_idx_q[0]   <= gnt_idx;
      for (int s = 1; s < TcmRspLatency; s++) begin
        pipe_valid_q[s] <= pipe_valid_q[s-1];
        pipe_idx_q[s]   <= pipe_idx_q[s-1];
      end
    end
  end

  always_comb begin : p_rsp_route
    rsp_valid_o = '0;
    if (out_rsp_valid_i) begin
      rsp_valid_o[pipe_idx_q[TcmRspLatency-1]] = 1'b1;
    end
  end

  assign rsp_o = out_rsp_i;

  `IDSCP_ASSERT_ONEHOT0(a_gnt_onehot, gnt, clk_i, rst_ni)
  `IDSCP_ASSERT_HANDSHAKE(a_out_hs, out_req_valid_o, out_req_ready_i, out_req_o, clk_i, rst_ni)
  for (genvar p = 0; p < NumPorts; p++) begin : gen_port_hs
    `IDSCP_ASSERT_HANDSHAKE(a_in_hs, req_valid_i[p], req_ready_o[p], req_i[p], clk_i, rst_ni)
  end
  `IDSCP_ASSERT(a_rsp_expected, out_rsp_valid_i |-> pipe_valid_q[TcmRspLatency-1], clk_i, rst_ni)
  `IDSCP_ASSERT(a_rsp_on_time, pipe_valid_q[TcmRspLatency-1] |-> out_rsp_valid_i, clk_i, rst_ni)

endmodule
