// idscp_cp_rvc_expand: expands a 16-bit RV32C instruction into its 32-bit equivalent.
// Function: combinational. compressed_i selects expansion of insn_i[15:0]; otherwise insn_i is
// passed through. illegal_o flags reserved and unsupported (floating-point) encodings; HINT
// encodings expand to their (harmless) base instructions.
// Latency: combinational, used in D in front of the decoder, one instance per hart head.
`include "idscp_assert.svh"

module idscp_cp_rvc_expand
  import idscp_riscv_pkg::*;
  import idscp_cp_pkg::*;
(
    // Instruction in
    input  logic [31:0] insn_i,
    input  logic        compressed_i,
    // Expanded instruction out
    output logic [31:0] insn_o,
    output logic        illegal_o
);

  // Quadrant (bits [1:0]); 11 marks a 32-bit instruction.
  localparam int unsigned QuadW = 2;
  localparam logic [1:0] QuadC0 = 2'b00;
  localparam logic [1:0] QuadC1 = 2'b01;
  localparam logic [1:0] QuadC2 = 2'b10;
  localparam logic [1:0] Quad32 = 2'b11;
  localparam reg_idx_t RegZero = 5'd0;
  localparam reg_idx_t RegRa = 5'd1;
  localparam reg_idx_t RegSp = 5'd2;
  // The 3-bit register fields rd', rs1' and rs2' name x8..x15.
  localparam logic [1:0] RegPrimeBase = 2'b01;
  // funct3 of JALR.
  localparam logic [2:0] F3Jalr = 3'b000;

  logic     [15:0] c;
  logic     [ 1:0] quad;
  logic     [ 2:0] funct3;
  logic     [ 1:0] funct2;
  logic     [ 1:0] funct2_ca;
  logic            funct4_lo;
  logic            ca_wide;
  logic            shamt_hi;
  logic     [ 4:0] shamt;
  reg_idx_t        rd_full;
  reg_idx_t        rs2_full;
  reg_idx_t        rd_prime;
  reg_idx_t        rs1_prime;
  reg_idx_t        rs2_prime;
  logic     [11:0] imm_ci;
  logic     [11:0] imm_addi4spn;
  logic     [11:0] imm_lw;
  logic     [11:0] imm_lwsp;
  logic     [11:0] imm_swsp;
  logic     [11:0] imm_addi16sp;
  logic     [20:0] imm_j;
  logic     [12:0] imm_b;
  logic     [31:0] expanded;
  logic            illegal;

  // Fields of the RV32C formats of the specification: quadrant [1:0], funct3 [15:13]; rd/rs1
  // [11:7] and rs2 [6:2] (CR, CI, CSS); rd'/rs2' [4:2] and rs1' [9:7] (CIW, CL, CS, CA, CB);
  // funct2 [11:10] (CB and CA arithmetic) and [6:5] (CA); bit 12: the lowest funct4 bit (CR),
  // funct6 bit 2 (CA: the RV64 SUBW/ADDW and reserved encodings) or shift amount bit 5 (CI and
  // CB shifts, reserved in RV32), whose bits [4:0] are [6:2].
  assign c = insn_i[15:0];
  assign quad = c[QuadW-1:0];
  assign funct3 = c[15:13];
  assign funct2 = c[11:10];
  assign funct2_ca = c[6:5];
  assign funct4_lo = c[12];
  assign ca_wide = c[12];
  assign shamt_hi = c[12];
  assign shamt = c[6:2];
  assign rd_full = c[11:7];
  assign rs2_full = c[6:2];
  assign rd_prime = {RegPrimeBase, c[4:2]};
  assign rs1_prime = {RegPrimeBase, c[9:7]};
  assign rs2_prime = {RegPrimeBase, c[4:2]};

  // Immediates of the compressed formats (the bit positions of the specification's immediate
  // encodings), sign- or zero-extended to the base format width.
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
      unique case (quad)
        QuadC0: begin
          unique case (funct3)
            3'b000: begin
              expanded = {imm_addi4spn, RegSp, F3_ADD_SUB, rd_prime, OPC_OP_IMM};
              illegal  = (imm_addi4spn == '0);
            end
            3'b010: begin
              expanded = {imm_lw, rs1_prime, F3_LW, rd_prime, OPC_LOAD};
              illegal  = 1'b0;
            end
            3'b110: begin
              expanded = {imm_lw[11:5], rs2_prime, rs1_prime, F3_SW, imm_lw[4:0], OPC_STORE};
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
              expanded = {imm_ci, RegZero, F3_ADD_SUB, rd_full, OPC_OP_IMM};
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
              unique case (funct2)
                2'b00: begin
                  expanded = {F7Base, shamt, rs1_prime, F3_SRL_SRA, rs1_prime, OPC_OP_IMM};
                  illegal  = shamt_hi;
                end
                2'b01: begin
                  expanded = {F7_ALT, shamt, rs1_prime, F3_SRL_SRA, rs1_prime, OPC_OP_IMM};
                  illegal  = shamt_hi;
                end
                2'b10: begin
                  expanded = {imm_ci, rs1_prime, F3_AND, rs1_prime, OPC_OP_IMM};
                end
                default: begin
                  unique case (funct2_ca)
                    2'b00: expanded = {F7_ALT, rs2_prime, rs1_prime, F3_ADD_SUB, rs1_prime, OPC_OP};
                    2'b01: expanded = {F7Base, rs2_prime, rs1_prime, F3_XOR, rs1_prime, OPC_OP};
                    2'b10: expanded = {F7Base, rs2_prime, rs1_prime, F3_OR, rs1_prime, OPC_OP};
                    default: expanded = {F7Base, rs2_prime, rs1_prime, F3_AND, rs1_prime, OPC_OP};
                  endcase
                  illegal = ca_wide;
                end
              endcase
            end
            3'b101: begin
              expanded = {imm_j[20], imm_j[10:1], imm_j[11], imm_j[19:12], RegZero, OPC_JAL};
              illegal  = 1'b0;
            end
            3'b110: begin
              expanded = {
                imm_b[12],
                imm_b[10:5],
                RegZero,
                rs1_prime,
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
                RegZero,
                rs1_prime,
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
              expanded = {F7Base, shamt, rd_full, F3_SLL, rd_full, OPC_OP_IMM};
              illegal  = shamt_hi;
            end
            3'b010: begin
              expanded = {imm_lwsp, RegSp, F3_LW, rd_full, OPC_LOAD};
              illegal  = (rd_full == '0);
            end
            3'b100: begin
              illegal = 1'b0;
              if (!funct4_lo) begin
                if (rs2_full == '0) begin
                  expanded = {12'd0, rd_full, F3Jalr, RegZero, OPC_JALR};
                  illegal  = (rd_full == '0);
                end else begin
                  expanded = {F7Base, rs2_full, RegZero, F3_ADD_SUB, rd_full, OPC_OP};
                end
              end else begin
                if ((rs2_full == '0) && (rd_full == '0)) begin
                  expanded = INSN_EBREAK;
                end else if (rs2_full == '0) begin
                  expanded = {12'd0, rd_full, F3Jalr, RegRa, OPC_JALR};
                end else begin
                  expanded = {F7Base, rs2_full, rd_full, F3_ADD_SUB, rd_full, OPC_OP};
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
        default: illegal = 1'b1;  // Quad32: not a compressed instruction
      endcase
    end
  end

  assign insn_o = expanded;
  assign illegal_o = illegal;

  // ------------------------------------------------------------------ assertions
  // From the RV32C chapter of the RISC-V specification, for every input value.
`ifndef SYNTHESIS
  insn_fields_t a_out;
  logic a_rvc_opcode;
  logic a_word_access;

  assign a_out = insn_o;
  // The base instructions of RV32C without floating point; C.EBREAK is its only SYSTEM one.
  assign a_rvc_opcode = (a_out.opcode inside {OPC_OP_IMM, OPC_OP, OPC_LOAD, OPC_STORE, OPC_JAL,
                                              OPC_JALR, OPC_BRANCH, OPC_LUI}) ||
                        (insn_o == INSN_EBREAK);
  // C.LW, C.SW, C.LWSP and C.SWSP are the only RV32C loads and stores.
  assign a_word_access = !(a_out.opcode inside {OPC_LOAD, OPC_STORE}) || (a_out.funct3 == F3_LW);
`endif

  `IDSCP_ASSERT_FINAL(PassThrough, compressed_i || ((insn_o == insn_i) && !illegal_o),
                      "a 32-bit instruction is changed or flagged illegal")
  `IDSCP_ASSERT_FINAL(ExpandedIs32Bit, !compressed_i || illegal_o || (insn_o[QuadW-1:0] == Quad32),
                      "an expansion is not a 32-bit encoding")
  `IDSCP_ASSERT_FINAL(Quad32Illegal, !(compressed_i && (quad == Quad32)) || illegal_o,
                      "a 32-bit encoding is expanded as a compressed one")
  `IDSCP_ASSERT_FINAL(ZeroIllegal, !(compressed_i && (c == '0)) || illegal_o,
                      "the all-zero compressed instruction is not illegal")
  `IDSCP_ASSERT_FINAL(RvcOpcode, !compressed_i || illegal_o || a_rvc_opcode,
                      "an expansion is not an RV32C base instruction")
  `IDSCP_ASSERT_FINAL(RvcWordAccess, !compressed_i || illegal_o || a_word_access,
                      "an expanded load or store is not a word access")
  `IDSCP_ASSERT_FINAL(ExpandKnown, $isunknown({insn_i, compressed_i}) || !$isunknown
                      ({a_out, illegal_o}), "unknown expansion of a known instruction")

endmodule
