// idscp_cdc_handshake: clock-domain crossing of a data word with a four-phase req/ack handshake.
// Function: the source accepts a word (src_valid_i && src_ready_o), captures it in a register and
// raises req. req crosses to the destination through a two-flop synchronizer; the destination
// takes the majority of its last three synchronized samples, presents the held word
// (dst_valid_o) until dst_ready_i, then raises ack. ack crosses back the same way; the source
// drops req, the destination drops ack when it sees req low, and the source is ready again when
// it sees ack low. The captured word does not change from req rising until ack is seen low, so
// the multi-bit data path needs no synchronizer (constrain it as a bounded-delay path). The
// captured word is a datapath register without reset, loaded only at acceptance: a reset of the
// source side clears the request but not the word, so a destination that still sees the request
// presents the accepted word whole. src_ready_o is high in reset: the source offers no word
// while its side is in reset (it would be lost and would replace the held word).
// Every register but the synchronizer stages is triplicated (idscp_tmr_reg); src_err_o and
// dst_err_o report their disagreements per domain. One flipped synchronizer stage changes one
// sample, which the majority of three samples masks: no request or acknowledge is invented or
// lost, a change is taken at most one cycle earlier or later than without the flip.
// Latency: about three destination cycles from acceptance to dst_valid_o; a new word is accepted
// about two round trips (four synchronizer-and-majority delays) after the previous one.
// Resets: either side may enter reset first, but the two must overlap: once one side's reset is
// asserted, the other's is asserted before the first is released.
`include "idscp_assert.svh"

module idscp_cdc_handshake #(
    parameter int unsigned Width = 1
) (
    // Source domain: valid/ready input port, voter disagreement of the source registers
    input  logic             src_clk_i,
    input  logic             src_rst_ni,
    input  logic             src_valid_i,
    output logic             src_ready_o,
    input  logic [Width-1:0] src_data_i,
    output logic             src_err_o,
    // Destination domain: valid/ready output port, voter disagreement of the destination registers
    input  logic             dst_clk_i,
    input  logic             dst_rst_ni,
    output logic             dst_valid_o,
    input  logic             dst_ready_i,
    output logic [Width-1:0] dst_data_o,
    output logic             dst_err_o
);

  `IDSCP_STATIC_ASSERT(g_width_check, Width >= 1, "idscp_cdc_handshake: Width must be at least 1")

  // Samples kept after the synchronizer: with its output they form the three-sample majority.
  localparam int unsigned HistW = 2;

  function automatic logic maj3(logic a, logic b, logic c);
    return (a & b) | (a & c) | (b & c);
  endfunction

  // Source domain
  logic             src_req_q;
  logic             src_req_d;
  logic             src_ack_sync;
  logic [HistW-1:0] src_ack_hist_q;
  logic             src_ack_seen;
  logic [Width-1:0] src_data_q;
  logic             src_accept;
  logic             src_err_req;
  logic             src_err_hist;
  logic             src_err_data;

  // Destination domain
  logic             dst_ack_q;
  logic             dst_ack_d;
  logic             dst_req_sync;
  logic [HistW-1:0] dst_req_hist_q;
  logic             dst_req_seen;
  logic             dst_err_ack;
  logic             dst_err_hist;

  // Source: ready when both handshake phases of the previous word have completed.
  assign src_ready_o = !src_req_q && !src_ack_seen;
  assign src_accept  = src_valid_i && src_ready_o;

  always_comb begin : p_src_req
    src_req_d = src_req_q;
    if (src_accept) begin
      src_req_d = 1'b1;
    end else if (src_req_q && src_ack_seen) begin
      src_req_d = 1'b0;
    end
  end

  // req drives the destination's synchronizer through the vote of its three copies. All copies
  // load the same value at one edge and the majority is monotonic, so the vote changes once per
  // transition and does not glitch when one copy is upset.
  idscp_tmr_reg #(
      .Width(1)
  ) u_src_req_q (
      .clk_i (src_clk_i),
      .rst_ni(src_rst_ni),
      .en_i  (1'b1),
      .d_i   (src_req_d),
      .q_o   (src_req_q),
      .err_o (src_err_req)
  );

  // Held data register: a datapath register without reset, loaded only at acceptance (no request
  // pending). It keeps the accepted word through a reset of either side.
  idscp_tmr_reg #(
      .Width   (Width),
      .HasReset(1'b0)
  ) u_src_data_q (
      .clk_i (src_clk_i),
      .rst_ni(src_rst_ni),
      .en_i  (src_accept),
      .d_i   (src_data_i),
      .q_o   (src_data_q),
      .err_o (src_err_data)
  );

  idscp_sync #(
      .Width     (1),
      .ResetValue(1'b0)
  ) u_sync_req (
      .clk_i (dst_clk_i),
      .rst_ni(dst_rst_ni),
      .d_i   (src_req_q),
      .q_o   (dst_req_sync)
  );

  idscp_tmr_reg #(
      .Width(HistW)
  ) u_dst_req_hist_q (
      .clk_i (dst_clk_i),
      .rst_ni(dst_rst_ni),
      .en_i  (1'b1),
      .d_i   ({dst_req_hist_q[0], dst_req_sync}),
      .q_o   (dst_req_hist_q),
      .err_o (dst_err_hist)
  );

  assign dst_req_seen = maj3(dst_req_sync, dst_req_hist_q[0], dst_req_hist_q[1]);

  // Destination: the word is valid while req is seen high and not yet acknowledged.
  assign dst_valid_o  = dst_req_seen && !dst_ack_q;
  assign dst_data_o   = src_data_q;

  always_comb begin : p_dst_ack
    dst_ack_d = dst_ack_q;
    if (dst_valid_o && dst_ready_i) begin
      dst_ack_d = 1'b1;
    end else if (!dst_req_seen) begin
      dst_ack_d = 1'b0;
    end
  end

  idscp_tmr_reg #(
      .Width(1)
  ) u_dst_ack_q (
      .clk_i (dst_clk_i),
      .rst_ni(dst_rst_ni),
      .en_i  (1'b1),
      .d_i   (dst_ack_d),
      .q_o   (dst_ack_q),
      .err_o (dst_err_ack)
  );

  idscp_sync #(
      .Width     (1),
      .ResetValue(1'b0)
  ) u_sync_ack (
      .clk_i (src_clk_i),
      .rst_ni(src_rst_ni),
      .d_i   (dst_ack_q),
      .q_o   (src_ack_sync)
  );

  idscp_tmr_reg #(
      .Width(HistW)
  ) u_src_ack_hist_q (
      .clk_i (src_clk_i),
      .rst_ni(src_rst_ni),
      .en_i  (1'b1),
      .d_i   ({src_ack_hist_q[0], src_ack_sync}),
      .q_o   (src_ack_hist_q),
      .err_o (src_err_hist)
  );

  assign src_ack_seen = maj3(src_ack_sync, src_ack_hist_q[0], src_ack_hist_q[1]);

  assign src_err_o = src_err_req || src_err_data || src_err_hist;
  assign dst_err_o = dst_err_ack || dst_err_hist;

  // Source port protocol and held data.
  `IDSCP_ASSERT_HANDSHAKE(SrcHandshake, src_valid_i, src_ready_o, src_data_i, src_clk_i, src_rst_ni)
  `IDSCP_ASSERT(SrcDataHeld, src_req_q |=> $stable(src_data_q), src_clk_i, src_rst_ni)
  `IDSCP_ASSERT_KNOWN(SrcReadyKnown, src_ready_o, src_clk_i, src_rst_ni)
  // Destination port: the word stays valid and stable until taken.
  `IDSCP_ASSERT_HANDSHAKE(DstHandshake, dst_valid_o, dst_ready_i, dst_data_o, dst_clk_i, dst_rst_ni)
  `IDSCP_ASSERT_KNOWN(DstValidKnown, dst_valid_o, dst_clk_i, dst_rst_ni)
  `IDSCP_ASSERT_KNOWN(DstDataKnown, dst_valid_o ? dst_data_o : '0, dst_clk_i, dst_rst_ni)

endmodule
