// idscp_cc_rvc: RV32C expander of the control core.
// Function: maps a 16-bit compressed instruction to its 32-bit equivalent; a 32-bit instruction
// (bits [1:0] == 2'b11) passes through. Encodings that are reserved, RV64-only or need F/D are
// flagged illegal. Register numbers above x15 are left in the expanded form; the decoder rejects
// them (RV32E).
// Latency: combinational, no handshake.
`include "idscp_assert.svh"

module idscp_cc_rvc #(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain
) (
    // Clock and reset of the assertions only (the logic is combinational)
    input  logic        clk_i,
    input  logic        rst_ni,
    // Instruction as fetched
    input  logic [31:0] insn_i,
    // Expanded instruction
    output logic [31:0] insn_o,
    output logic        compressed_o,
    output logic        illegal_o
);

  import idscp_riscv_pkg::*;

  `IDSCP_STATIC_ASSERT(g_cfg_check, idscp_cfg_pkg::cfg_check(Cfg), "idscp_cc_rvc: illegal Cfg")

  localparam logic [1:0] QuadC0 = 2'b00;
  localparam logic [1:0] QuadC1 = 2'b01;
  localparam logic [1:0] QuadC2 = 2'b10;
  localparam logic [4:0] RegZero = 5'd0;
  localparam logic [4:0] RegRa = 5'd1;
  localparam logic [4:0] RegSp = 5'd2;

  logic [15:0] c;
  logic [ 4:0] rd_full;
  logic [ 4:0] rs2_full;
  logic [ 4:0] rd_prime;
  logic [ 4:0] rs1_prime;
  logic [11:0] imm6_sext;
  logic [11:0] jump_off;
  logic [ 8:0] branch_off;
  logic [ 9:0] addi4spn_imm;
  logic [11:0] addi16sp_imm;
  logic [ 6:0] lw_off;
  logic [ 7:0] lwsp_off;
  logic [ 7:0] swsp_off;
  logic [31:0] jal_form;
  logic [31:0] branch_form;

  assign c = insn_i[15:0];
  assign rd_full = c[11:7];
  assign rs2_full = c[6:2];
  assign rd_prime = {2'b01, c[4:2]};
  assign rs1_prime = {2'b01, c[9:7]};
  assign imm6_sext = {{7{c[12]}}, c[6:2]};
  assign jump_off = {c[12], c[8], c[10:9], c[6], c[7], c[2], c[11], c[5:3], 1'b0};
  assign branch_off = {c[12], c[6:5], c[2], c[11:10], c[4:3], 1'b0};
  assign addi4spn_imm = {c[10:7], c[12:11], c[5], c[6], 2'b00};
  assign addi16sp_imm = {{3{c[12]}}, c[4:3], c[5], c[2], c[6], 4'b0000};
  assign lw_off = {c[5], c[12:10], c[6], 2'b00};
  assign lwsp_off = {c[3:2], c[12], c[6:4], 2'b00};
  assign swsp_off = {c[8:7], c[12:9], 2'b00};
  // JAL with the sign-extended compressed offset; rd is inserted per instruction.
  assign jal_form = {jump_off[11], jump_off[10:1], jump_off[11], {8{jump_off[11]}}, 5'd0, OPC_JAL};
  // BEQ/BNE rs1', x0 with the sign-extended offset; funct3 is inserted per instruction.
  assign branch_form = {
    branch_off[8],
    {3{branch_off[8]}},
    branch_off[7:5],
    RegZero,
    rs1_prime,
    3'b000,
    branch_off[4:1],
    branch_off[8],
    OPC_BRANCH
  };

  // Offsets are even: bit 0 is implied by the encodings.
  logic unused_rvc;
  assign unused_rvc = ^{jump_off[0], branch_off[0]};

  always_comb begin
    insn_o = insn_i;
    compressed_o = (c[1:0] != 2'b11);
    illegal_o = 1'b0;
    if (compressed_o) begin
      insn_o = '0;
      illegal_o = 1'b1;
      unique case (c[1:0])
        QuadC0: begin
          unique case (c[15:13])
            3'b000: begin  // c.addi4spn (nzuimm == 0 covers the all-zero instruction)
              insn_o = {2'b00, addi4spn_imm, RegSp, F3_ADD_SUB, rd_prime, OPC_OP_IMM};
              illegal_o = (addi4spn_imm == '0);
            end
            3'b010: begin  // c.lw
              insn_o = {5'b0, lw_off, rs1_prime, F3_LW, rd_prime, OPC_LOAD};
              illegal_o = 1'b0;
            end
            3'b110: begin  // c.sw
              insn_o = {5'b0, lw_off[6:5], rd_prime, rs1_prime, F3_SW, lw_off[4:0], OPC_STORE};
              illegal_o = 1'b0;
            end
            default: ;  // c.fld, c.flw, c.fsd, c.fsw, reserved
          endcase
        end
        QuadC1: begin
          unique case (c[15:13])
            3'b000: begin  // c.addi, c.nop
              insn_o = {imm6_sext, rd_full, F3_ADD_SUB, rd_full, OPC_OP_IMM};
              illegal_o = 1'b0;
            end
            3'b001: begin  // c.jal
              insn_o = jal_form;
              insn_o[11:7] = RegRa;
              illegal_o = 1'b0;
            end
            3'b010: begin  // c.li
              insn_o = {imm6_sext, RegZero, F3_ADD_SUB, rd_full, OPC_OP_IMM};
              illegal_o = 1'b0;
            end
            3'b011: begin
              if (rd_full == RegSp) begin  // c.addi16sp
                insn_o = {addi16sp_imm, RegSp, F3_ADD_SUB, RegSp, OPC_OP_IMM};
              end else begin  // c.lui
                insn_o = {{15{c[12]}}, c[6:2], rd_full, OPC_LUI};
              end
              illegal_o = ({c[12], c[6:2]} == '0);
            end
            3'b100: begin
              unique case (c[11:10])
                2'b00: begin  // c.srli
                  insn_o = {7'b0000000, c[6:2], rs1_prime, F3_SRL_SRA, rs1_prime, OPC_OP_IMM};
                  illegal_o = c[12];
                end
                2'b01: begin  // c.srai
                  insn_o = {F7_ALT, c[6:2], rs1_prime, F3_SRL_SRA, rs1_prime, OPC_OP_IMM};
                  illegal_o = c[12];
                end
                2'b10: begin  // c.andi
                  insn_o = {imm6_sext, rs1_prime, F3_AND, rs1_prime, OPC_OP_IMM};
                  illegal_o = 1'b0;
                end
                default: begin  // c.sub, c.xor, c.or, c.and (c[12] set: RV64 or reserved)
                  unique case (c[6:5])
                    2'b00:   insn_o = {F7_ALT, rd_prime, rs1_prime, F3_ADD_SUB, rs1_prime, OPC_OP};
                    2'b01:   insn_o = {7'b0, rd_prime, rs1_prime, F3_XOR, rs1_prime, OPC_OP};
                    2'b10:   insn_o = {7'b0, rd_prime, rs1_prime, F3_OR, rs1_prime, OPC_OP};
                    default: insn_o = {7'b0, rd_prime, rs1_prime, F3_AND, rs1_prime, OPC_OP};
                  endcase
                  illegal_o = c[12];
                end
              endcase
            end
            3'b101: begin  // c.j
              insn_o = jal_form;
              illegal_o = 1'b0;
            end
            3'b110: begin  // c.beqz
              insn_o = branch_form;
              insn_o[14:12] = F3_BEQ;
              illegal_o = 1'b0;
            end
            default: begin  // c.bnez
              insn_o = branch_form;
              insn_o[14:12] = F3_BNE;
              illegal_o = 1'b0;
            end
          endcase
        end
        QuadC2: begin
          unique case (c[15:13])
            3'b000: begin  // c.slli
              insn_o = {7'b0000000, c[6:2], rd_full, F3_SLL, rd_full, OPC_OP_IMM};
              illegal_o = c[12];
            end
            3'b010: begin  // c.lwsp
              insn_o = {4'b0, lwsp_off, RegSp, F3_LW, rd_full, OPC_LOAD};
              illegal_o = (rd_full == RegZero);
            end
            3'b100: begin
              illegal_o = 1'b0;
              if (!c[12]) begin
                if (rs2_full == RegZero) begin  // c.jr
                  insn_o = {12'b0, rd_full, 3'b000, RegZero, OPC_JALR};
                  illegal_o = (rd_full == RegZero);
                end else begin  // c.mv
                  insn_o = {7'b0, rs2_full, RegZero, F3_ADD_SUB, rd_full, OPC_OP};
                end
              end else begin
                if ((rd_full == RegZero) && (rs2_full == RegZero)) begin  // c.ebreak
                  insn_o = INSN_EBREAK;
                end else if (rs2_full == RegZero) begin  // c.jalr
                  insn_o = {12'b0, rd_full, 3'b000, RegRa, OPC_JALR};
                end else begin  // c.add
                  insn_o = {7'b0, rs2_full, rd_full, F3_ADD_SUB, rd_full, OPC_OP};
                end
              end
            end
            3'b110: begin  // c.swsp
              insn_o = {4'b0, swsp_off[7:5], rs2_full, RegSp, F3_SW, swsp_off[4:0], OPC_STORE};
              illegal_o = 1'b0;
            end
            default: ;  // c.fldsp, c.flwsp, c.fsdsp, c.fswsp
          endcase
        end
        default: ;
      endcase
    end
  end

  // A legal expansion is always a 32-bit encoding.
  `IDSCP_ASSERT(ExpandedIs32Bit, illegal_o || (insn_o[1:0] == 2'b11), clk_i, rst_ni)
  `IDSCP_ASSERT(PassThrough32, (insn_i[1:0] == 2'b11) |-> (!compressed_o && (insn_o == insn_i)),
                clk_i, rst_ni)

endmodule
