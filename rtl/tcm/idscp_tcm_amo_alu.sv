// idscp_tcm_amo_alu: function of an RV32A AMO on the old memory word and the register operand.
// SWAP returns the operand; ADD, XOR, AND, OR; MIN/MAX signed, MINU/MAXU unsigned.
// Purely combinational, one 32-bit adder and two comparators in parallel: it sits in its own
// pipeline cycle after the registered old word (the AMO write-back cycle of a DTCM bank).
`include "idscp_assert.svh"

module idscp_tcm_amo_alu #(
    parameter int unsigned Width = 32
) (
    input  idscp_pkg::amo_op_e             op_i,
    input  logic               [Width-1:0] old_i,
    input  logic               [Width-1:0] operand_i,
    output logic               [Width-1:0] result_o
);

  import idscp_pkg::*;

  `IDSCP_STATIC_ASSERT(gen_width_check, Width == XLen, "AMOs operate on XLEN-bit words")

  logic [Width-1:0] sum;
  logic less_signed;
  logic less_unsigned;

  assign sum = old_i + operand_i;
  assign less_signed = $signed(old_i) < $signed(operand_i);
  assign less_unsigned = old_i < operand_i;

  always_comb begin
    result_o = operand_i;
    unique case (op_i)
      AMO_SWAP: result_o = operand_i;
      AMO_ADD:  result_o = sum;
      AMO_XOR:  result_o = old_i ^ operand_i;
      AMO_AND:  result_o = old_i & operand_i;
      AMO_OR:   result_o = old_i | operand_i;
      AMO_MIN:  result_o = less_signed ? old_i : operand_i;
      AMO_MAX:  result_o = less_signed ? operand_i : old_i;
      AMO_MINU: result_o = less_unsigned ? old_i : operand_i;
      AMO_MAXU: result_o = less_unsigned ? operand_i : old_i;
      default:  result_o = operand_i;
    endcase
  end

endmodule
