// idscp_cp_mul: two-stage pipelined 32x32 multiplier (MUL, MULH, MULHSU, MULHU).
// Function: stage 1 (X) forms four signed 17x17 partial products of the operand halves (the
// upper halves are sign- or zero-extended by the operation); they are registered. Stage 2 (M)
// compresses them with two carry-save layers and adds with a carry-select adder: the low 32 bits
// and both versions of the high 32 bits are three parallel 32-bit adders.
// Latency: operands in X (en_i), result_o valid in the next cycle (M). No handshake.
`include "idscp_assert.svh"

module idscp_cp_mul
  import idscp_pkg::*;
  import idscp_cp_pkg::*;
(
    // Clock
    input  logic    clk_i,
    input  logic    rst_ni,
    // Stage 1 (X)
    input  logic    en_i,
    input  mul_op_e op_i,
    input  word_t   a_i,
    input  word_t   b_i,
    // Stage 2 (M)
    output word_t   result_o
);

  localparam int unsigned HalfW = XLen / 2;
  localparam int unsigned ProdW = 2 * XLen;
  localparam int unsigned PartW = 2 * (HalfW + 1);

  logic a_signed;
  logic b_signed;
  logic signed [HalfW:0] a_lo;
  logic signed [HalfW:0] a_hi;
  logic signed [HalfW:0] b_lo;
  logic signed [HalfW:0] b_hi;
  logic signed [PartW-1:0] p_ll_d;
  logic signed [PartW-1:0] p_lh_d;
  logic signed [PartW-1:0] p_hl_d;
  logic signed [PartW-1:0] p_hh_d;
  logic signed [PartW-1:0] p_ll_q;
  logic signed [PartW-1:0] p_lh_q;
  logic signed [PartW-1:0] p_hl_q;
  logic signed [PartW-1:0] p_hh_q;
  logic high_q;
  logic [ProdW-1:0] t0;
  logic [ProdW-1:0] t1;
  logic [ProdW-1:0] t2;
  logic [ProdW-1:0] t3;
  logic [ProdW-1:0] s1;
  logic [ProdW-1:0] c1;
  logic [ProdW-1:0] s2;
  logic [ProdW-1:0] c2;
  logic [XLen:0] low_sum;
  logic [XLen-1:0] high_sum0;
  logic [XLen-1:0] high_sum1;

  // ------------------------------------------------------------------ stage 1: partial products
  assign a_signed = (op_i == MUL_MULH) || (op_i == MUL_MULHSU);
  assign b_signed = (op_i == MUL_MULH);
  assign a_lo = {1'b0, a_i[HalfW-1:0]};
  assign b_lo = {1'b0, b_i[HalfW-1:0]};
  assign a_hi = {a_signed & a_i[XLen-1], a_i[XLen-1:HalfW]};
  assign b_hi = {b_signed & b_i[XLen-1], b_i[XLen-1:HalfW]};
  assign p_ll_d = a_lo * b_lo;
  assign p_lh_d = a_lo * b_hi;
  assign p_hl_d = a_hi * b_lo;
  assign p_hh_d = a_hi * b_hi;

  // Datapath registers: written only when a multiply is in X.
  always_ff @(posedge clk_i) begin
    if (en_i) begin
      p_ll_q <= p_ll_d;
      p_lh_q <= p_lh_d;
      p_hl_q <= p_hl_d;
      p_hh_q <= p_hh_d;
      high_q <= (op_i != MUL_MUL);
    end
  end

  // ------------------------------------------------------------------ stage 2: sum
  assign t0 = ProdW'(p_ll_q);
  assign t1 = ProdW'(p_lh_q) << HalfW;
  assign t2 = ProdW'(p_hl_q) << HalfW;
  assign t3 = ProdW'(p_hh_q) << XLen;
  assign s1 = t0 ^ t1 ^ t2;
  assign c1 = ((t0 & t1) | (t0 & t2) | (t1 & t2)) << 1;
  assign s2 = s1 ^ c1 ^ t3;
  assign c2 = ((s1 & c1) | (s1 & t3) | (c1 & t3)) << 1;
  assign low_sum = {1'b0, s2[XLen-1:0]} + {1'b0, c2[XLen-1:0]};
  assign high_sum0 = s2[ProdW-1:XLen] + c2[ProdW-1:XLen];
  assign high_sum1 = s2[ProdW-1:XLen] + c2[ProdW-1:XLen] + 1'b1;

  always_comb begin
    if (!high_q) begin
      result_o = low_sum[XLen-1:0];
    end else begin
      result_o = low_sum[XLen] ? high_sum1 : high_sum0;
    end
  end

  `IDSCP_ASSERT_KNOWN(EnKnown, en_i, clk_i, rst_ni)

endmodule
