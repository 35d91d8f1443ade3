// idscp_tcm_amo_alu: function of an RV32A AMO on the old memory word and the register operand.
// SWAP returns the operand; ADD, XOR, AND, OR; MIN/MAX signed, MINU/MAXU unsigned.
// Purely combinational (idscp_pkg::amo_apply: one 32-bit adder and two comparators in
// parallel): it sits in its own pipeline cycle after the registered old word (the AMO
// write-back cycle of a DTCM bank).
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

  assign result_o = amo_apply(op_i, old_i, operand_i);

endmodule
