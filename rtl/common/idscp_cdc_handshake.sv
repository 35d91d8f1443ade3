// idscp_cdc_handshake: clock-domain crossing of a data word with a four-phase req/ack handshake.
// Function: the source accepts a word (src_valid_i && src_ready_o), captures it in a register and
// raises req. req crosses to the destination through a two-flop synchronizer; the destination
// presents the held word (dst_valid_o) until dst_ready_i, then raises ack. ack crosses back; the
// source drops req, the destination drops ack when it sees req low, and the source is ready
// again when it sees ack low. The captured word does not change from req rising until ack is seen
// low, so the multi-bit data path needs no synchronizer (constrain it as a bounded-delay path).
// Latency: about two destination cycles from acceptance to dst_valid_o; a new word is accepted
// about two round trips (four synchronizer delays) after the previous one.
// Both resets must be asserted together (one reset source, synchronized per domain).
`include "idscp_assert.svh"

module idscp_cdc_handshake #(
    parameter int unsigned Width = 1
) (
    // Source domain: valid/ready input port
    input  logic             src_clk_i,
    input  logic             src_rst_ni,
    input  logic             src_valid_i,
    output logic             src_ready_o,
    input  logic [Width-1:0] src_data_i,
    // Destination domain: valid/ready output port
    input  logic             dst_clk_i,
    input  logic             dst_rst_ni,
    output logic             dst_valid_o,
    input  logic             dst_ready_i,
    output logic [Width-1:0] dst_data_o
);

  `IDSCP_STATIC_ASSERT(g_width_check, Width >= 1, "idscp_cdc_handshake: Width must be at least 1")

  // Source domain
  logic             src_req_q;
  logic             src_req_d;
  logic             src_ack_sync;
  logic [Width-1:0] src_data_q;
  logic             src_accept;

  // Destination domain
  logic             dst_ack_q;
  logic             dst_ack_d;
  logic             dst_req_sync;

  // Source: ready when both handshake phases of the previous word have completed.
  assign src_ready_o = !src_req_q && !src_ack_sync;
  assign src_accept  = src_valid_i && src_ready_o;

  always_comb begin
    src_req_d = src_req_q;
    if (src_accept) begin
      src_req_d = 1'b1;
    end else if (src_req_q && src_ack_sync) begin
      src_req_d = 1'b0;
    end
  end

  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      src_req_q <= 1'b0;
    end else begin
      src_req_q <= src_req_d;
    end
  end

  // Held data register: loads only while no request is pending.
  always_ff @(posedge src_clk_i) begin
    if (src_accept) begin
      src_data_q <= src_data_i;
    end
  end

  idscp_sync #(
      .Width     (1),
      .ResetValue(1'b0)
  ) u_sync_req (
      .clk_i (dst_clk_i),
      .rst_ni(dst_rst_ni),
      .d_i   (src_req_q),
      .q_o   (dst_req_sync)
  );

  // Destination: the word is valid while req is seen high and not yet acknowledged.
  assign dst_valid_o = dst_req_sync && !dst_ack_q;
  assign dst_data_o  = src_data_q;

  always_comb begin
    dst_ack_d = dst_ack_q;
    if (dst_valid_o && dst_ready_i) begin
      dst_ack_d = 1'b1;
    end else if (!dst_req_sync) begin
      dst_ack_d = 1'b0;
    end
  end

  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      dst_ack_q <= 1'b0;
    end else begin
      dst_ack_q <= dst_ack_d;
    end
  end

  idscp_sync #(
      .Width     (1),
      .ResetValue(1'b0)
  ) u_sync_ack (
      .clk_i (src_clk_i),
      .rst_ni(src_rst_ni),
      .d_i   (dst_ack_q),
      .q_o   (src_ack_sync)
  );

  // Source port protocol and held data.
  `IDSCP_ASSERT_HANDSHAKE(SrcHandshake, src_valid_i, src_ready_o, src_data_i, src_clk_i, src_rst_ni)
  `IDSCP_ASSERT(SrcDataHeld, src_req_q |=> $stable(src_data_q), src_clk_i, src_rst_ni)
  `IDSCP_ASSERT_KNOWN(SrcReadyKnown, src_ready_o, src_clk_i, src_rst_ni)
  // Destination port: the word stays valid and stable until taken.
  `IDSCP_ASSERT_HANDSHAKE(DstHandshake, dst_valid_o, dst_ready_i, dst_data_o, dst_clk_i, dst_rst_ni)
  `IDSCP_ASSERT_KNOWN(DstValidKnown, dst_valid_o, dst_clk_i, dst_rst_ni)
  `IDSCP_ASSERT_KNOWN(DstDataKnown, dst_valid_o ? dst_data_o : '0, dst_clk_i, dst_rst_ni)

endmodule
