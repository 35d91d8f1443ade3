// idscp_cc_muldiv: iterative multiply/divide unit of the control core (all eight M operations).
// Function: radix-16 shift-add multiply (four multiplier bits per cycle: four partial products
// and the accumulator reduced by three carry-save levels, then one 36-bit adder) and radix-2
// restoring divide (33-bit adder), both on operand magnitudes; MUL and MULHU use the operands
// as they are. The sign is applied in a final cycle, skipped when nothing is negated. Division
// by zero returns all ones (quotient) and the dividend (remainder); the signed overflow
// -2^31 / -1 returns -2^31 and 0, as the ISA defines.
// Latency: 1 setup + 8 (multiply) or 32 (divide) iteration cycles + 1 sign cycle when a result
// is negated; done_o rises in the 10th cycle after req_i rises for MUL, MULHU and a non-negative
// MULH/MULHSU product (11th for a negative one), in the 34th or 35th for a divide, and stays high
// until ack_i. busy_o (the operation has started) is high from the cycle after req_i rises up
// to the cycle of ack_i; kill_i abandons the operation at once.
// Handshake: req_i is held with stable operands until ack_i (the instruction stays in execute).
`include "idscp_assert.svh"

module idscp_cc_muldiv #(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // Operation
    input  logic                   req_i,
    input  logic             [2:0] op_i,      // funct3 of the M instruction
    input  idscp_pkg::word_t       a_i,
    input  idscp_pkg::word_t       b_i,
    input  logic                   ack_i,     // result consumed (instruction leaves execute)
    input  logic                   kill_i,    // pipeline flush
    // Result
    output logic                   done_o,
    output logic                   busy_o,    // started, not yet acknowledged (from flops)
    output idscp_pkg::word_t       result_o,
    // Voter disagreement
    output logic                   tmr_err_o
);

  import idscp_pkg::*;
  import idscp_riscv_pkg::*;

  `IDSCP_STATIC_ASSERT(g_cfg_check, idscp_cfg_pkg::cfg_check(Cfg), "idscp_cc_muldiv: illegal Cfg")

  localparam int unsigned CntW = 5;
  localparam int unsigned MulDigitW = 4;  // multiplier bits per cycle

  typedef enum logic [1:0] {
    MD_IDLE = 2'd0,
    MD_CALC = 2'd1,
    MD_SIGN = 2'd2,
    MD_DONE = 2'd3
  } md_state_e;

  md_state_e state_d;
  md_state_e state_q;
  logic [1:0] state_bits;
  logic [CntW-1:0] cnt_d;
  logic [CntW-1:0] cnt_q;
  word_t hi_d;  // product high word / partial remainder
  word_t hi_q;
  word_t lo_d;  // product low word / quotient
  word_t lo_q;
  word_t opnd_d;  // multiplicand / divisor magnitude
  word_t opnd_q;
  logic neg_hi_d;  // negate the high word (MULH*: product; REM: remainder)
  logic neg_hi_q;
  logic neg_lo_d;  // negate the low word (quotient)
  logic neg_lo_q;
  logic [4:0] err;

  idscp_tmr_reg #(
      .Width(2),
      .ResetValue(MD_IDLE)
  ) u_state_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(state_d),
      .q_o(state_bits),
      .err_o(err[0])
  );
  assign state_q = md_state_e'(state_bits);
  idscp_tmr_reg #(
      .Width(CntW)
  ) u_cnt_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(cnt_d),
      .q_o(cnt_q),
      .err_o(err[1])
  );
  idscp_tmr_reg #(
      .Width(XLen)
  ) u_hi_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(hi_d),
      .q_o(hi_q),
      .err_o(err[2])
  );
  idscp_tmr_reg #(
      .Width(XLen)
  ) u_lo_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(lo_d),
      .q_o(lo_q),
      .err_o(err[3])
  );
  idscp_tmr_reg #(
      .Width(XLen + 2)
  ) u_opnd_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i({opnd_d, neg_hi_d, neg_lo_d}),
      .q_o({opnd_q, neg_hi_q, neg_lo_q}),
      .err_o(err[4])
  );

  assign tmr_err_o = |err;

  logic  is_div;
  logic  a_signed;
  logic  b_signed;
  logic  a_neg;
  logic  b_neg;
  word_t a_mag;
  word_t b_mag;
  logic  div_by_zero;

  assign is_div = op_i[2];
  assign a_signed = (op_i == F3_MULH) || (op_i == F3_MULHSU) || (op_i == F3_DIV) ||
                    (op_i == F3_REM);
  assign b_signed = (op_i == F3_MULH) || (op_i == F3_DIV) || (op_i == F3_REM);
  assign a_neg = a_signed && a_i[XLen-1];
  assign b_neg = b_signed && b_i[XLen-1];
  assign a_mag = a_neg ? (~a_i + 1'b1) : a_i;
  assign b_mag = b_neg ? (~b_i + 1'b1) : b_i;
  assign div_by_zero = (b_i == '0);

  // Divide: subtract the divisor from the shifted partial remainder (33-bit adder).
  logic [XLen:0] rem_shift;
  logic [XLen:0] sum;
  logic          carry;  // no borrow: the divisor fits

  assign rem_shift = {hi_q, lo_q[XLen-1]};
  assign {carry, sum} = {1'b0, rem_shift} + {1'b0, ~{1'b0, opnd_q}} + (XLen + 2)'(1);

  // The partial remainder stays below the divisor, so the difference's top bit is zero
  // whenever it is taken (carry).
  logic unused_md;
  assign unused_md = sum[XLen];

  // Multiply, radix 16: hi + opnd * lo[3:0]. The four partial products and the accumulator are
  // reduced to two vectors by three carry-save levels (one full adder each), then added once;
  // the sum is below 2^36, so no carry leaves bit 35 at any level.
  localparam int unsigned MulW = XLen + MulDigitW;
  localparam int unsigned MulIter = XLen / MulDigitW;

  logic [MulDigitW-1:0][MulW-1:0] pp;
  logic [MulW-1:0] acc;
  logic [MulW-1:0] s1;
  logic [MulW-1:0] c1;
  logic [MulW-1:0] s2;
  logic [MulW-1:0] c2;
  logic [MulW-1:0] s3;
  logic [MulW-1:0] c3;
  logic [MulW-1:0] msum;

  always_comb begin
    for (int unsigned k = 0; k < MulDigitW; k++) begin
      pp[k] = lo_q[k] ? (MulW'(opnd_q) << k) : '0;
    end
  end

  assign acc  = MulW'(hi_q);
  assign s1   = acc ^ pp[0] ^ pp[1];
  assign c1   = ((acc & pp[0]) | (acc & pp[1]) | (pp[0] & pp[1])) << 1;
  assign s2   = s1 ^ c1 ^ pp[2];
  assign c2   = ((s1 & c1) | (s1 & pp[2]) | (c1 & pp[2])) << 1;
  assign s3   = s2 ^ c2 ^ pp[3];
  assign c3   = ((s2 & c2) | (s2 & pp[3]) | (c2 & pp[3])) << 1;
  assign msum = s3 + c3;

  logic last_iter;
  logic need_sign;

  assign last_iter = is_div ? (cnt_q == CntW'(XLen - 1)) : (cnt_q == CntW'(MulIter - 1));
  assign need_sign = neg_hi_q || neg_lo_q;

  always_comb begin
    state_d = state_q;
    cnt_d = cnt_q;
    hi_d = hi_q;
    lo_d = lo_q;
    opnd_d = opnd_q;
    neg_hi_d = neg_hi_q;
    neg_lo_d = neg_lo_q;
    unique case (state_q)
      MD_IDLE: begin
        if (req_i) begin
          state_d = MD_CALC;
          cnt_d = '0;
          hi_d = '0;
          if (is_div) begin
            lo_d = a_mag;
            opnd_d = b_mag;
            neg_lo_d = (a_neg ^ b_neg) && !div_by_zero;
            neg_hi_d = a_neg;
          end else begin
            lo_d = b_mag;
            opnd_d = a_mag;
            neg_lo_d = 1'b0;
            neg_hi_d = a_neg ^ b_neg;
          end
        end
      end
      MD_CALC: begin
        cnt_d = cnt_q + 1'b1;
        if (is_div) begin
          if (carry) begin
            hi_d = sum[XLen-1:0];
          end else begin
            hi_d = rem_shift[XLen-1:0];
          end
          lo_d = {lo_q[XLen-2:0], carry};
        end else begin
          hi_d = msum[MulW-1:MulDigitW];
          lo_d = {msum[MulDigitW-1:0], lo_q[XLen-1:MulDigitW]};
        end
        if (last_iter) begin
          state_d = need_sign ? MD_SIGN : MD_DONE;
        end
      end
      MD_SIGN: begin
        state_d = MD_DONE;
        if (is_div) begin
          if (neg_hi_q) hi_d = ~hi_q + 1'b1;
          if (neg_lo_q) lo_d = ~lo_q + 1'b1;
        end else if (neg_hi_q) begin
          {hi_d, lo_d} = ~{hi_q, lo_q} + 1'b1;
        end
      end
      default: begin  // MD_DONE
        if (ack_i) begin
          state_d = MD_IDLE;
        end
      end
    endcase
    if (kill_i) begin
      state_d = MD_IDLE;
    end
  end

  assign done_o = (state_q == MD_DONE);
  assign busy_o = (state_q != MD_IDLE);

  always_comb begin
    unique case (op_i)
      F3_MUL, F3_DIV, F3_DIVU: result_o = lo_q;
      default:                 result_o = hi_q;  // MULH, MULHSU, MULHU, REM, REMU
    endcase
  end

  `IDSCP_ASSERT(AckOnlyWhenDone, ack_i |-> done_o, clk_i, rst_ni)
  `IDSCP_ASSERT(
      OperandsStable,
      (req_i && (state_q != MD_IDLE) && !kill_i && !ack_i) |=> (kill_i || !req_i || ($stable(a_i)
      && $stable(b_i) && $stable(op_i))), clk_i, rst_ni)

endmodule
