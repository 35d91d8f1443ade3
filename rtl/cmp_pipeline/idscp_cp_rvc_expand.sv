// idscp_cp_rvc_expand: expands a 16-bit RV32C instruction into its 32-bit equivalent.
// Function: combinational. compressed_i selects expansion of insn_i[15:0]; otherwise insn_i is
// passed through. illegal_o flags reserved and unsupported (floating-point) encodings; HINT
// encodings expand to their (harmless) base instructions.
// Latency: combinational, used in D in front of the decoder, one instance per hart head.
`include "idscp_assert.svh"

module idscp_cp_rvc_expand
  import idscp_riscv_pkg::*;
(
    // Instruction in
    input  logic [31:0] insn_i,
    input  logic        compressed_i,
    // Expanded instruction out
    output logic [31:0] insn_o,
    output logic        illegal_o
);

  localparam logic [1:0] QuadC0 = 2'b00;
  localparam logic [1:0] QuadC1 = 2'b01;
  localparam logic [1:0] QuadC2 = 2'b10;
  localparam logic [4:0] RegRa = 5'd1;
  localparam logic [4:0] RegSp = 5'd2;

  logic [15:0] c;
  logic [ 2:0] funct3;
  logic [ 4:0] rd_full;
  logic [ 4:0] rs2_full;
  logic [ 4:0] rd_prime;
  logic [ 4:0] rs2_prime;
  logic [11:0] imm_ci;
  logic [11:0] imm_addi4spn;
  logic [11:0] imm_lw;
  logic [11:0] imm_lwsp;
  logic [11:0] imm_swsp;
  logic [11:0] imm_addi16sp;
  logic [20:0] imm_j;
  logic [12:0] imm_b;
  logic [31:0] expanded;
  logic        illegal;

  assign c = insn_i[15:0];
  assign funct3 = c[15:13];
  assign rd_full = c[11:7];
  assign rs2_full = c[6:2];
  assign rd_prime = {2'b01, c[4:2]};
  assign rs2_prime = {2'b01, c[4:2]};

  // Immediates of the compressed formats, sign- or zero-extended to the base format width.
  assign imm_ci = {{7{c[12]}}, c[6:2]};
  assign imm_addi4spn = {2'b00, c[10:7], c[12:11], c[5], c[6], 2'b00};
  assign imm_lw = {5'b00000, c[5], c[12:10], c[6], 2'b00};
  assign imm_lwsp = {4'b0000, c[3:2], c[12], c[6:4], 2'b00};
  assign imm_swsp = {4'b0000, c[8:7], c[12:9], 2'b00};
  assign imm_addi16sp = {{3{c[12]}}, c[4:3], c[5], c[2], c[6], 4'b0000};
  assign imm_j = {{10{c[12]}}, c[8], c[10:9], c[6], c[7], c[2], c[11], c[5:3], 1'b0};
  assign imm_b = {{5{c[12]}}, c[6:5], c[2], c[11:10], c[4:3], 1'b0};

  // Quadrant 0: stack-pointer based add, word load and store.
  always_comb begin
    expanded = insn_i;
    illegal  = 1'b0;
    if (compressed_i) begin
      illegal  = 1'b1;
      expanded = '0;
      unique case (c[1:0])
        QuadC0: begin
          unique case (funct3)
            3'b000: begin
              expanded = {imm_addi4spn, RegSp, F3_ADD_SUB, rd_prime, OPC_OP_IMM};
              illegal  = (c[12:5] == '0);
            end
            3'b010: begin
              expanded = {imm_lw, {2'b01, c[9:7]}, F3_LW, rd_prime, OPC_LOAD};
              illegal  = 1'b0;
            end
            3'b110: begin
              expanded = {imm_lw[11:5], rs2_prime, {2'b01, c[9:7]}, F3_SW, imm_lw[4:0], OPC_STORE};
              illegal  = 1'b0;
            end
            default: illegal = 1'b1;
          endcase
        end
        QuadC1: begin
          unique case (funct3)
            3'b000: begin
              expanded = {imm_ci, rd_full, F3_ADD_SUB, rd_full, OPC_OP_IMM};
              illegal  = 1'b0;
            end
            3'b001: begin
              expanded = {imm_j[20], imm_j[10:1], imm_j[11], imm_j[19:12], RegRa, OPC_JAL};
              illegal  = 1'b0;
            end
            3'b010: begin
              expanded = {imm_ci, 5'd0, F3_ADD_SUB, rd_full, OPC_OP_IMM};
              illegal  = 1'b0;
            end
            3'b011: begin
              if (rd_full == RegSp) begin
                expanded = {imm_addi16sp, RegSp, F3_ADD_SUB, RegSp, OPC_OP_IMM};
              end else begin
                expanded = {{15{c[12]}}, c[6:2], rd_full, OPC_LUI};
              end
              illegal = ({c[12], c[6:2]} == '0);
            end
            3'b100: begin
              illegal = 1'b0;
              unique case (c[11:10])
                2'b00: begin
                  expanded = {
                    7'b0000000, c[6:2], {2'b01, c[9:7]}, F3_SRL_SRA, {2'b01, c[9:7]}, OPC_OP_IMM
                  };
                  illegal = c[12];
                end
                2'b01: begin
                  expanded = {
                    F7_ALT, c[6:2], {2'b01, c[9:7]}, F3_SRL_SRA, {2'b01, c[9:7]}, OPC_OP_IMM
                  };
                  illegal = c[12];
                end
                2'b10: begin
                  expanded = {imm_ci, {2'b01, c[9:7]}, F3_AND, {2'b01, c[9:7]}, OPC_OP_IMM};
                end
                default: begin
                  unique case (c[6:5])
                    2'b00:
                    expanded = {
                      F7_ALT, rs2_prime, {2'b01, c[9:7]}, F3_ADD_SUB, {2'b01, c[9:7]}, OPC_OP
                    };
                    2'b01:
                    expanded = {
                      7'b0000000, rs2_prime, {2'b01, c[9:7]}, F3_XOR, {2'b01, c[9:7]}, OPC_OP
                    };
                    2'b10:
                    expanded = {
                      7'b0000000, rs2_prime, {2'b01, c[9:7]}, F3_OR, {2'b01, c[9:7]}, OPC_OP
                    };
                    default:
                    expanded = {
                      7'b0000000, rs2_prime, {2'b01, c[9:7]}, F3_AND, {2'b01, c[9:7]}, OPC_OP
                    };
                  endcase
                  illegal = c[12];
                end
              endcase
            end
            3'b101: begin
              expanded = {imm_j[20], imm_j[10:1], imm_j[11], imm_j[19:12], 5'd0, OPC_JAL};
              illegal  = 1'b0;
            end
            3'b110: begin
              expanded = {
                imm_b[12],
                imm_b[10:5],
                5'd0,
                {2'b01, c[9:7]},
                F3_BEQ,
                imm_b[4:1],
                imm_b[11],
                OPC_BRANCH
              };
              illegal = 1'b0;
            end
            default: begin
              expanded = {
                imm_b[12],
                imm_b[10:5],
                5'd0,
                {2'b01, c[9:7]},
                F3_BNE,
                imm_b[4:1],
                imm_b[11],
                OPC_BRANCH
              };
              illegal = 1'b0;
            end
          endcase
        end
        QuadC2: begin
          unique case (funct3)
            3'b000: begin
              expanded = {7'b0000000, c[6:2], rd_full, F3_SLL, rd_full, OPC_OP_IMM};
              illegal  = c[12];
            end
            3'b010: begin
              expanded = {imm_lwsp, RegSp, F3_LW, rd_full, OPC_LOAD};
              illegal  = (rd_full == '0);
            end
            3'b100: begin
              illegal = 1'b0;
              if (!c[12]) begin
                if (rs2_full == '0) begin
                  expanded = {12'd0, rd_full, 3'b000, 5'd0, OPC_JALR};
                  illegal  = (rd_full == '0);
                end else begin
                  expanded = {7'b0000000, rs2_full, 5'd0, F3_ADD_SUB, rd_full, OPC_OP};
                end
              end else begin
                if ((rs2_full == '0) && (rd_full == '0)) begin
                  expanded = INSN_EBREAK;
                end else if (rs2_full == '0) begin
                  expanded = {12'd0, rd_full, 3'b000, RegRa, OPC_JALR};
                end else begin
                  expanded = {7'b0000000, rs2_full, rd_full, F3_ADD_SUB, rd_full, OPC_OP};
                end
              end
            end
            3'b110: begin
              expanded = {imm_swsp[11:5], rs2_full, RegSp, F3_SW, imm_swsp[4:0], OPC_STORE};
              illegal  = 1'b0;
            end
            default: illegal = 1'b1;
          endcase
        end
        default: illegal = 1'b1;  // bits [1:0] = 11 is not a compressed instruction
      endcase
    end
  end

  assign insn_o = expanded;
  assign illegal_o = illegal;

endmodule
