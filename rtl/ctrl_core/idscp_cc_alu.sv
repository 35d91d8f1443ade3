// idscp_cc_alu: integer ALU of the control core.
// Function: add/subtract (one 32-bit adder, also the address generator and JALR target),
// shifts, logic, set-less-than, and the branch comparisons of a against b (equal, signed and
// unsigned less-than) computed in parallel with the selected result.
// Latency: combinational, no handshake.
`include "idscp_assert.svh"

module idscp_cc_alu #(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain
) (
    // Clock and reset of the assertions only (the logic is combinational)
    input  logic                  clk_i,
    input  logic                  rst_ni,
    // Operands and function
    input  idscp_pkg::word_t      a_i,
    input  idscp_pkg::word_t      b_i,
    input  idscp_cc_pkg::alu_op_e op_i,
    // Result and comparisons of a against b
    output idscp_pkg::word_t      result_o,
    output logic                  eq_o,
    output logic                  lt_o,
    output logic                  ltu_o
);

  import idscp_pkg::*;
  import idscp_cc_pkg::*;

  `IDSCP_STATIC_ASSERT(g_cfg_check, idscp_cfg_pkg::cfg_check(Cfg), "idscp_cc_alu: illegal Cfg")

  localparam int unsigned ShamtW = 5;

  logic sub;
  word_t sum;
  logic [ShamtW-1:0] shamt;
  word_t shift_right;
  word_t shift_left;

  assign sub = (op_i == ALU_SUB);
  assign sum = a_i + (sub ? ~b_i : b_i) + XLen'(sub);
  assign shamt = b_i[ShamtW-1:0];
  assign shift_left = a_i << shamt;
  assign shift_right = word_t'($signed({(op_i == ALU_SRA) && a_i[XLen-1], a_i}) >>> shamt);

  assign eq_o = (a_i == b_i);
  assign ltu_o = (a_i < b_i);
  assign lt_o = ($signed(a_i) < $signed(b_i));

  always_comb begin
    unique case (op_i)
      ALU_ADD, ALU_SUB: result_o = sum;
      ALU_SLL:          result_o = shift_left;
      ALU_SLT:          result_o = {31'b0, lt_o};
      ALU_SLTU:         result_o = {31'b0, ltu_o};
      ALU_XOR:          result_o = a_i ^ b_i;
      ALU_SRL, ALU_SRA: result_o = shift_right;
      ALU_OR:           result_o = a_i | b_i;
      ALU_AND:          result_o = a_i & b_i;
      default:          result_o = sum;
    endcase
  end

  `IDSCP_ASSERT(CompareConsistent, !(eq_o && (lt_o || ltu_o)), clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(ResultKnown, result_o, clk_i, rst_ni)

endmodule
