// idscp_cc_decoder: RV32EM + Zicsr + Zifencei instruction decoder of the control core.
// Function: decodes an expanded 32-bit instruction into register indices, immediate, ALU
// function, result source and action flags. Unknown encodings, the A extension, register
// numbers above x15 (RV32E) and non-zero RV32 shift-amount bit 5 are illegal; an illegal
// instruction has every action flag clear. CSR privilege and existence are checked at
// writeback, where the CSR file is accessed.
// Latency: combinational, no handshake.
`include "idscp_assert.svh"

module idscp_cc_decoder #(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain
) (
    // Clock and reset of the assertions only (the logic is combinational)
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // Expanded instruction
    input  logic               [31:0] insn_i,
    // Decoded fields
    output idscp_cc_pkg::dec_t        dec_o
);

  import idscp_pkg::*;
  import idscp_riscv_pkg::*;
  import idscp_cc_pkg::*;

  `IDSCP_STATIC_ASSERT(g_cfg_check, idscp_cfg_pkg::cfg_check(Cfg), "idscp_cc_decoder: illegal Cfg")

  logic [6:0] opcode;
  logic [2:0] funct3;
  logic [6:0] funct7;
  logic [4:0] rd_f;
  logic [4:0] rs1_f;
  logic [4:0] rs2_f;
  word_t imm_i;
  word_t imm_s;
  word_t imm_b;
  word_t imm_u;
  word_t imm_j;
  logic illegal;
  logic rd_used;
  dec_t dec;

  assign opcode = insn_i[6:0];
  assign funct3 = insn_i[14:12];
  assign funct7 = insn_i[31:25];
  assign rd_f   = insn_i[11:7];
  assign rs1_f  = insn_i[19:15];
  assign rs2_f  = insn_i[24:20];
  assign imm_i  = {{20{insn_i[31]}}, insn_i[31:20]};
  assign imm_s  = {{20{insn_i[31]}}, insn_i[31:25], insn_i[11:7]};
  assign imm_b  = {{19{insn_i[31]}}, insn_i[31], insn_i[7], insn_i[30:25], insn_i[11:8], 1'b0};
  assign imm_u  = {insn_i[31:12], 12'b0};
  assign imm_j  = {{11{insn_i[31]}}, insn_i[31], insn_i[19:12], insn_i[20], insn_i[30:21], 1'b0};

  // Main decode by major opcode.
  always_comb begin
    dec = '0;
    illegal = 1'b0;
    rd_used = 1'b0;
    dec.rd = rd_f[RegIdxW-1:0];
    dec.rs1 = rs1_f[RegIdxW-1:0];
    dec.rs2 = rs2_f[RegIdxW-1:0];
    dec.funct3 = funct3;
    dec.alu_op = ALU_ADD;
    dec.res_sel = RES_ALU;
    dec.csr_op = CSR_OP_NONE;
    unique case (opcode)
      OPC_LUI: begin  // x0 + imm
        rd_used = 1'b1;
        dec.rs1 = '0;
        dec.imm = imm_u;
        dec.use_imm = 1'b1;
      end
      OPC_AUIPC: begin
        rd_used = 1'b1;
        dec.imm = imm_u;
        dec.res_sel = RES_PC_IMM;
      end
      OPC_JAL: begin
        rd_used = 1'b1;
        dec.imm = imm_j;
        dec.res_sel = RES_LINK;
        dec.jal = 1'b1;
      end
      OPC_JALR: begin
        rd_used = 1'b1;
        dec.rs1_re = 1'b1;
        dec.imm = imm_i;
        dec.use_imm = 1'b1;
        dec.res_sel = RES_LINK;
        dec.jalr = 1'b1;
        illegal = (funct3 != 3'b000);
      end
      OPC_BRANCH: begin
        dec.rs1_re = 1'b1;
        dec.rs2_re = 1'b1;
        dec.imm = imm_b;
        dec.branch = 1'b1;
        illegal = (funct3 == 3'b010) || (funct3 == 3'b011);
      end
      OPC_LOAD: begin
        rd_used = 1'b1;
        dec.rs1_re = 1'b1;
        dec.imm = imm_i;
        dec.use_imm = 1'b1;
        dec.res_sel = RES_LOAD;
        dec.load = 1'b1;
        illegal = !(funct3 inside {F3_LB, F3_LH, F3_LW, F3_LBU, F3_LHU});
      end
      OPC_STORE: begin
        dec.rs1_re = 1'b1;
        dec.rs2_re = 1'b1;
        dec.imm = imm_s;
        dec.use_imm = 1'b1;
        dec.store = 1'b1;
        illegal = !(funct3 inside {F3_SB, F3_SH, F3_SW});
      end
      OPC_OP_IMM: begin
        rd_used = 1'b1;
        dec.rs1_re = 1'b1;
        dec.imm = imm_i;
        dec.use_imm = 1'b1;
        unique case (funct3)
          F3_ADD_SUB: dec.alu_op = ALU_ADD;
          F3_SLT:     dec.alu_op = ALU_SLT;
          F3_SLTU:    dec.alu_op = ALU_SLTU;
          F3_XOR:     dec.alu_op = ALU_XOR;
          F3_OR:      dec.alu_op = ALU_OR;
          F3_AND:     dec.alu_op = ALU_AND;
          F3_SLL: begin
            dec.alu_op = ALU_SLL;
            illegal = (funct7 != 7'b0000000);
          end
          default: begin  // F3_SRL_SRA
            dec.alu_op = funct7[5] ? ALU_SRA : ALU_SRL;
            illegal = (funct7 != 7'b0000000) && (funct7 != F7_ALT);
          end
        endcase
      end
      OPC_OP: begin
        rd_used = 1'b1;
        dec.rs1_re = 1'b1;
        dec.rs2_re = 1'b1;
        if (funct7 == F7_MULDIV) begin
          dec.muldiv  = 1'b1;
          dec.res_sel = RES_MULDIV;
        end else begin
          unique case (funct3)
            F3_ADD_SUB: dec.alu_op = funct7[5] ? ALU_SUB : ALU_ADD;
            F3_SLL:     dec.alu_op = ALU_SLL;
            F3_SLT:     dec.alu_op = ALU_SLT;
            F3_SLTU:    dec.alu_op = ALU_SLTU;
            F3_XOR:     dec.alu_op = ALU_XOR;
            F3_SRL_SRA: dec.alu_op = funct7[5] ? ALU_SRA : ALU_SRL;
            F3_OR:      dec.alu_op = ALU_OR;
            default:    dec.alu_op = ALU_AND;
          endcase
          illegal = !((funct7 == 7'b0000000) ||
                      ((funct7 == F7_ALT) && ((funct3 == F3_ADD_SUB) ||
                                              (funct3 == F3_SRL_SRA))));
        end
      end
      OPC_MISC_MEM: begin
        // FENCE has no flag here: writeback (its wait for posted stores) and the early-load
        // check take it from the raw bits (idscp_cc_wb_mem, idscp_cc_core).
        dec.fence_i = (funct3 == F3_FENCE_I);
        illegal = (funct3 != F3_FENCE) && (funct3 != F3_FENCE_I);
      end
      OPC_SYSTEM: begin
        if (funct3 == F3_PRIV) begin
          dec.ecall = (insn_i == INSN_ECALL);
          dec.ebreak = (insn_i == INSN_EBREAK);
          dec.mret = (insn_i == INSN_MRET);
          dec.wfi = (insn_i == INSN_WFI);
          illegal = !(dec.ecall || dec.ebreak || dec.mret || dec.wfi);
        end else begin
          rd_used = 1'b1;
          dec.csr_op = csr_op_e'(funct3[1:0]);
          dec.csr_imm = funct3[2];
          dec.rs1_re = !funct3[2];
          dec.imm = {27'b0, rs1_f};
          dec.res_sel = RES_CSR;
          dec.csr_we = (funct3[1:0] == F3_CSRRW[1:0]) || (rs1_f != '0);
          illegal = (funct3 == 3'b100);
        end
      end
      default: illegal = 1'b1;
    endcase
    dec.rd_we = rd_used && (rd_f != '0);
    // RV32E: only x0..x15 exist.
    if ((rd_used && rd_f[4]) || (dec.rs1_re && rs1_f[4]) || (dec.rs2_re && rs2_f[4])) begin
      illegal = 1'b1;
    end
    if (illegal) begin
      dec = '0;
      dec.illegal = 1'b1;
    end
  end

  assign dec_o = dec;

  // At most one instruction class is decoded; an illegal instruction has no action.
  `IDSCP_ASSERT_ONEHOT0(OneClass, {dec_o.branch, dec_o.jal, dec_o.jalr, dec_o.load, dec_o.store,
                                   dec_o.muldiv, dec_o.csr_op != CSR_OP_NONE, dec_o.ecall,
                                   dec_o.ebreak, dec_o.mret, dec_o.wfi, dec_o.fence_i}, clk_i,
                        rst_ni)
  `IDSCP_ASSERT(IllegalNoAction, dec_o.illegal |-> !(dec_o.rd_we || dec_o.load || dec_o.store),
                clk_i, rst_ni)

endmodule
