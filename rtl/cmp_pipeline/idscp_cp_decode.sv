// idscp_cp_decode: RV32IMA + Zicsr + Zifencei decoder of the compute pipeline (machine mode),
// with Zba, Zbb, Zbc and Zbs (RV32) when ZbEn is set.
// Function: combinational decode of one expanded 32-bit instruction into the control fields of
// idscp_cp_pkg::dec_t: operands, ALU function, immediate, control-flow kind, load-store unit
// operation, multiply/divide, CSR access (with the CSR legality check), system instructions, and
// the bit-manipulation operation (X-stage unit, shifted ALU operand or carry-less multiply).
// Unknown encodings, unknown CSRs and writes to read-only CSRs set illegal; without ZbEn every
// bit-manipulation encoding is unknown and no logic of it is generated. With HpmEn the
// performance-monitor CSRs (Zihpm) are known as well. With CboEn the Zicbom cache-block
// operations (MISC-MEM, funct3 010) are memory instructions on the line of rs1; without it they
// are illegal.
// Latency: combinational, used in D (one instance per hart head).
`include "idscp_assert.svh"

module idscp_cp_decode
  import idscp_pkg::*;
  import idscp_riscv_pkg::*;
  import idscp_cmp_pkg::*;
  import idscp_cp_pkg::*;
#(
    parameter bit ZbEn  = 1'b0,
    // Performance-monitor CSRs
    parameter bit HpmEn = 1'b0,
    // Zicbom cache-block operations (write-back D-cache)
    parameter bit CboEn = 1'b0
) (
    // Expanded instruction and the expander's verdict
    input  logic [31:0] insn_i,
    input  logic        rvc_illegal_i,
    // Decoded fields
    output dec_t        dec_o
);

  localparam reg_idx_t RegRa = 5'd1;
  localparam reg_idx_t RegT0 = 5'd5;
  // funct7 of the A extension: funct5, then the aq and rl bits.
  localparam int unsigned AqRlW = 2;
  // funct7 of OP: bit 5 selects SUB and SRA.
  localparam int unsigned F7AltBit = 5;
  // funct3 of loads, stores, OP (M extension) and CSR instructions: bit 2 selects zero
  // extension (loads), divide (M) or the immediate source (CSR); bits [1:0] the access size,
  // the multiply or divide function or the CSR operation.
  localparam int unsigned F3ModBit = 2;
  localparam int unsigned F3OpW = 2;
  // CSR address (12 bits): bits [11:10] = 11 mark a read-only CSR.
  localparam int unsigned CsrAccessLsb = 10;
  localparam logic [1:0] CsrAccessRo = 2'b11;
  localparam int unsigned CsrAddrW = 12;
  // Zicbom: funct3 of the cache-block operations and their imm[11:0] (RISC-V CMO, Zicbom).
  localparam logic [2:0] F3Cbo = 3'b010;
  localparam logic [11:0] CboInval = 12'h000;
  localparam logic [11:0] CboClean = 12'h001;
  localparam logic [11:0] CboFlush = 12'h002;

  insn_fields_t insn;
  logic [6:0] opcode;
  logic [2:0] funct3;
  logic [6:0] funct7;
  logic [4:0] funct5;
  logic [CsrAddrW-1:0] csr_addr;
  reg_idx_t rs1;
  reg_idx_t rs2;
  reg_idx_t rd;
  word_t imm_i;
  word_t imm_s;
  word_t imm_b;
  word_t imm_u;
  word_t imm_j;
  logic csr_known;
  logic csr_read_only;
  // Bit-manipulation decode: the instruction is one (zb_hit) of the X-stage unit, a shift-add or
  // a carry-less multiply.
  logic zb_hit;
  logic zb_bitmanip;
  bitmanip_op_e zb_op;
  logic zb_clmul;
  logic [OpaShiftW-1:0] zb_opa_shift;
  logic rs1_link;
  logic rd_link;

  assign insn = insn_i;
  assign opcode = insn.opcode;
  assign funct3 = insn.funct3;
  assign funct7 = insn.funct7;
  assign funct5 = insn.funct7[$bits(funct7)-1:AqRlW];
  // The CSR address takes the place of the I-type immediate: {funct7, rs2}.
  assign csr_addr = {insn.funct7, insn.rs2};
  assign rs1 = insn.rs1;
  assign rs2 = insn.rs2;
  assign rd = insn.rd;
  // Immediates: the bit positions of the specification's I, S, B, U and J immediate encodings.
  assign imm_i = {{20{insn_i[31]}}, insn_i[31:20]};
  assign imm_s = {{20{insn_i[31]}}, insn_i[31:25], insn_i[11:7]};
  assign imm_b = {{19{insn_i[31]}}, insn_i[31], insn_i[7], insn_i[30:25], insn_i[11:8], 1'b0};
  assign imm_u = {insn_i[31:12], 12'd0};
  assign imm_j = {{11{insn_i[31]}}, insn_i[31], insn_i[19:12], insn_i[20], insn_i[30:21], 1'b0};
  assign rs1_link = (rs1 == RegRa) || (rs1 == RegT0);
  assign rd_link = (rd == RegRa) || (rd == RegT0);

  // CSRs implemented for instruction access (dcsr and dpc are reachable only in debug mode).
  assign csr_known = cmp_csr_known(csr_addr, HpmEn);

  assign csr_read_only = (csr_addr[CsrAddrW-1:CsrAccessLsb] == CsrAccessRo);

  // ------------------------------------------------------------------ bit manipulation
  // The encodings of the RISC-V Bit-Manipulation ISA-extensions (Zba, Zbb, Zbc, Zbs) for RV32:
  // funct7 values that the base and M decoders do not use, and funct3 values of the SUB/SRA
  // funct7 that base OP leaves free (andn, orn, xnor). A miss leaves the base decode, which
  // marks the encoding illegal.
  if (ZbEn) begin : g_zb
    always_comb begin
      zb_hit = 1'b0;
      zb_bitmanip = 1'b1;
      zb_op = BM_ANDN;
      zb_clmul = 1'b0;
      zb_opa_shift = funct3[F3ZbShAddLsb+:OpaShiftW];
      if (opcode == OPC_OP) begin
        unique case (funct7)
          F7ZbShiftAdd: begin
            zb_hit = (funct3 == F3ZbSh1Add) || (funct3 == F3ZbSh2Add) || (funct3 == F3ZbSh3Add);
            zb_bitmanip = 1'b0;
          end
          F7ZbLogicNot: begin
            unique case (funct3)
              F3ZbAndn: zb_op = BM_ANDN;
              F3ZbOrn:  zb_op = BM_ORN;
              default:  zb_op = BM_XNOR;
            endcase
            zb_hit = (funct3 == F3ZbAndn) || (funct3 == F3ZbOrn) || (funct3 == F3ZbXnor);
          end
          F7ZbMinMaxClmul: begin
            unique case (funct3)
              F3ZbMin:  zb_op = BM_MIN;
              F3ZbMinu: zb_op = BM_MINU;
              F3ZbMax:  zb_op = BM_MAX;
              default:  zb_op = BM_MAXU;
            endcase
            zb_clmul = (funct3 == F3ZbClmul) || (funct3 == F3ZbClmulr) || (funct3 == F3ZbClmulh);
            zb_bitmanip = !zb_clmul;
            zb_hit = zb_clmul || (funct3 == F3ZbMin) || (funct3 == F3ZbMinu) ||
                     (funct3 == F3ZbMax) || (funct3 == F3ZbMaxu);
          end
          F7ZbRotateCount: begin
            zb_hit = (funct3 == F3ZbLeft) || (funct3 == F3ZbRight);
            zb_op  = (funct3 == F3ZbRight) ? BM_ROR : BM_ROL;
          end
          F7ZbZextH: begin
            zb_hit = (funct3 == F3ZbZextH) && (rs2 == '0);
            zb_op  = BM_ZEXTH;
          end
          F7ZbBclrBext: begin
            zb_hit = (funct3 == F3ZbLeft) || (funct3 == F3ZbRight);
            zb_op  = (funct3 == F3ZbRight) ? BM_BEXT : BM_BCLR;
          end
          F7ZbBinvRev8: begin
            zb_hit = (funct3 == F3ZbLeft);
            zb_op  = BM_BINV;
          end
          F7ZbBsetOrcB: begin
            zb_hit = (funct3 == F3ZbLeft);
            zb_op  = BM_BSET;
          end
          default: zb_hit = 1'b0;
        endcase
      end else if (opcode == OPC_OP_IMM) begin
        unique case (funct7)
          F7ZbRotateCount: begin
            if (funct3 == F3ZbRight) begin
              zb_hit = 1'b1;
              zb_op  = BM_ROR;
            end else if (funct3 == F3ZbLeft) begin
              zb_hit = 1'b1;
              unique case (rs2)
                Rs2ZbClz: zb_op = BM_CLZ;
                Rs2ZbCtz: zb_op = BM_CTZ;
                Rs2ZbCpop: zb_op = BM_CPOP;
                Rs2ZbSextB: zb_op = BM_SEXTB;
                Rs2ZbSextH: zb_op = BM_SEXTH;
                default: zb_hit = 1'b0;
              endcase
            end
          end
          F7ZbBclrBext: begin
            zb_hit = (funct3 == F3ZbLeft) || (funct3 == F3ZbRight);
            zb_op  = (funct3 == F3ZbRight) ? BM_BEXT : BM_BCLR;
          end
          F7ZbBinvRev8: begin
            zb_hit = (funct3 == F3ZbLeft) || ((funct3 == F3ZbRight) && (rs2 == Rs2ZbRev8));
            zb_op  = (funct3 == F3ZbRight) ? BM_REV8 : BM_BINV;
          end
          F7ZbBsetOrcB: begin
            zb_hit = (funct3 == F3ZbLeft) || ((funct3 == F3ZbRight) && (rs2 == Rs2ZbOrcB));
            zb_op  = (funct3 == F3ZbRight) ? BM_ORCB : BM_BSET;
          end
          default: zb_hit = 1'b0;
        endcase
      end
      // Only a shift-add shifts operand A.
      if (!zb_hit || zb_bitmanip || zb_clmul) begin
        zb_opa_shift = '0;
      end
    end
  end else begin : g_no_zb
    assign zb_hit = 1'b0;
    assign zb_bitmanip = 1'b0;
    assign zb_op = BM_ANDN;
    assign zb_clmul = 1'b0;
    assign zb_opa_shift = '0;
  end

  always_comb begin
    dec_o = '0;
    dec_o.rs1 = rs1;
    dec_o.rs2 = rs2;
    dec_o.rd = rd;
    dec_o.funct3 = funct3;
    dec_o.alu_op = ALU_ADD;
    dec_o.opa_sel = OPA_RS1;
    dec_o.res_sel = RES_ALU;
    dec_o.lsu_op = LSU_LOAD;
    dec_o.amo = AMO_ADD;
    dec_o.mul_op = MUL_MUL;
    dec_o.div_op = DIV_DIV;
    dec_o.csr_op = CSR_OP_WRITE;
    dec_o.cf_kind = CF_NONE;
    dec_o.csr_addr = csr_addr;
    dec_o.mem_size = funct3[F3OpW-1:0];
    dec_o.mem_unsigned = funct3[F3ModBit];
    dec_o.illegal = 1'b0;
    unique case (opcode)
      OPC_LUI: begin
        dec_o.rd_we = 1'b1;
        dec_o.opa_sel = OPA_ZERO;
        dec_o.opb_imm = 1'b1;
        dec_o.imm = imm_u;
      end
      OPC_AUIPC: begin
        dec_o.rd_we = 1'b1;
        dec_o.opa_sel = OPA_PC;
        dec_o.opb_imm = 1'b1;
        dec_o.imm = imm_u;
      end
      OPC_JAL: begin
        dec_o.rd_we = 1'b1;
        dec_o.is_jal = 1'b1;
        dec_o.res_sel = RES_LINK;
        dec_o.imm = imm_j;
        dec_o.cf_kind = rd_link ? CF_CALL : CF_JAL;
      end
      OPC_JALR: begin
        dec_o.rd_we = 1'b1;
        dec_o.rs1_en = 1'b1;
        dec_o.is_jalr = 1'b1;
        dec_o.opb_imm = 1'b1;
        dec_o.res_sel = RES_LINK;
        dec_o.imm = imm_i;
        dec_o.illegal = (funct3 != 3'b000);
        if (rd_link) begin
          dec_o.cf_kind = CF_CALL;
        end else if (rs1_link && (rd == '0)) begin
          dec_o.cf_kind = CF_RET;
        end else begin
          dec_o.cf_kind = CF_JALR;
        end
      end
      OPC_BRANCH: begin
        dec_o.rs1_en = 1'b1;
        dec_o.rs2_en = 1'b1;
        dec_o.is_branch = 1'b1;
        dec_o.imm = imm_b;
        dec_o.cf_kind = CF_BRANCH;
        dec_o.illegal = (funct3 == 3'b010) || (funct3 == 3'b011);
      end
      OPC_LOAD: begin
        dec_o.rd_we = 1'b1;
        dec_o.rs1_en = 1'b1;
        dec_o.opb_imm = 1'b1;
        dec_o.imm = imm_i;
        dec_o.is_mem = 1'b1;
        dec_o.lsu_op = LSU_LOAD;
        dec_o.illegal = (funct3 == 3'b011) || (funct3 == 3'b110) || (funct3 == 3'b111);
      end
      OPC_STORE: begin
        dec_o.rs1_en = 1'b1;
        dec_o.rs2_en = 1'b1;
        dec_o.opb_imm = 1'b1;
        dec_o.imm = imm_s;
        dec_o.is_mem = 1'b1;
        dec_o.lsu_op = LSU_STORE;
        dec_o.illegal = funct3[F3ModBit] || (funct3[F3OpW-1:0] > SizeWord);
      end
      OPC_OP_IMM: begin
        dec_o.rd_we = 1'b1;
        dec_o.rs1_en = 1'b1;
        dec_o.opb_imm = 1'b1;
        dec_o.imm = imm_i;
        unique case (funct3)
          F3_ADD_SUB: dec_o.alu_op = ALU_ADD;
          F3_SLT: dec_o.alu_op = ALU_SLT;
          F3_SLTU: dec_o.alu_op = ALU_SLTU;
          F3_XOR: dec_o.alu_op = ALU_XOR;
          F3_OR: dec_o.alu_op = ALU_OR;
          F3_AND: dec_o.alu_op = ALU_AND;
          F3_SLL: begin
            dec_o.alu_op  = ALU_SLL;
            dec_o.illegal = (funct7 != F7Base);
          end
          default: begin
            dec_o.alu_op  = funct7[F7AltBit] ? ALU_SRA : ALU_SRL;
            dec_o.illegal = (funct7 != F7Base) && (funct7 != F7_ALT);
          end
        endcase
      end
      OPC_OP: begin
        dec_o.rd_we  = 1'b1;
        dec_o.rs1_en = 1'b1;
        dec_o.rs2_en = 1'b1;
        if (funct7 == F7_MULDIV) begin
          dec_o.is_mul = !funct3[F3ModBit];
          dec_o.is_div = funct3[F3ModBit];
          dec_o.mul_op = mul_op_e'({1'b0, funct3[F3OpW-1:0]});
          dec_o.div_op = div_op_e'(funct3[F3OpW-1:0]);
        end else begin
          dec_o.illegal = (funct7 != F7Base) &&
                          !((funct7 == F7_ALT) && ((funct3 == F3_ADD_SUB) ||
                                                   (funct3 == F3_SRL_SRA)));
          unique case (funct3)
            F3_ADD_SUB: dec_o.alu_op = funct7[F7AltBit] ? ALU_SUB : ALU_ADD;
            F3_SLL: dec_o.alu_op = ALU_SLL;
            F3_SLT: dec_o.alu_op = ALU_SLT;
            F3_SLTU: dec_o.alu_op = ALU_SLTU;
            F3_XOR: dec_o.alu_op = ALU_XOR;
            F3_SRL_SRA: dec_o.alu_op = funct7[F7AltBit] ? ALU_SRA : ALU_SRL;
            F3_OR: dec_o.alu_op = ALU_OR;
            default: dec_o.alu_op = ALU_AND;
          endcase
        end
      end
      OPC_AMO: begin
        dec_o.rd_we    = 1'b1;
        dec_o.rs1_en   = 1'b1;
        dec_o.rs2_en   = 1'b1;
        dec_o.opb_imm  = 1'b1;  // address is rs1 + 0; rs2 is the store data
        dec_o.is_mem   = 1'b1;
        dec_o.mem_size = SizeWord;
        dec_o.lsu_op   = LSU_AMO;
        dec_o.illegal  = (funct3 != F3_LW);
        unique case (funct5)
          F5_LR: begin
            dec_o.lsu_op  = LSU_LR;
            dec_o.rs2_en  = 1'b0;
            dec_o.illegal = (funct3 != F3_LW) || (rs2 != '0);
          end
          F5_SC: dec_o.lsu_op = LSU_SC;
          F5_AMOSWAP: dec_o.amo = AMO_SWAP;
          F5_AMOADD: dec_o.amo = AMO_ADD;
          F5_AMOXOR: dec_o.amo = AMO_XOR;
          F5_AMOAND: dec_o.amo = AMO_AND;
          F5_AMOOR: dec_o.amo = AMO_OR;
          F5_AMOMIN: dec_o.amo = AMO_MIN;
          F5_AMOMAX: dec_o.amo = AMO_MAX;
          F5_AMOMINU: dec_o.amo = AMO_MINU;
          F5_AMOMAXU: dec_o.amo = AMO_MAXU;
          default: dec_o.illegal = 1'b1;
        endcase
      end
      OPC_MISC_MEM: begin
        // FENCE ignores its fm/pred/succ fields (all orderings are treated as full fences).
        dec_o.is_mem   = 1'b1;
        dec_o.lsu_op   = (funct3 == F3_FENCE_I) ? LSU_FENCE_I : LSU_FENCE;
        dec_o.mem_size = SizeWord;
        dec_o.illegal  = (funct3 != F3_FENCE) && (funct3 != F3_FENCE_I);
        // Cache-block operations: the address is rs1 (no offset), one byte so that no address is
        // misaligned; rd must be x0.
        if (CboEn && (funct3 == F3Cbo)) begin
          dec_o.rs1_en   = 1'b1;
          dec_o.opb_imm  = 1'b1;  // rs1 + 0: the operation field sits where rs2 would be
          dec_o.imm      = '0;
          dec_o.mem_size = SizeByte;
          dec_o.illegal  = (rd != '0);
          unique case (insn_i[31:20])
            CboInval: dec_o.lsu_op = LSU_CBO_INVAL;
            CboClean: dec_o.lsu_op = LSU_CBO_CLEAN;
            CboFlush: dec_o.lsu_op = LSU_CBO_FLUSH;
            default:  dec_o.illegal = 1'b1;
          endcase
        end
      end
      OPC_SYSTEM: begin
        if (funct3 == F3_PRIV) begin
          dec_o.is_ecall = (insn_i == INSN_ECALL);
          dec_o.is_ebreak = (insn_i == INSN_EBREAK);
          dec_o.is_mret = (insn_i == INSN_MRET);
          dec_o.is_wfi = (insn_i == INSN_WFI);
          dec_o.illegal = !((insn_i == INSN_ECALL) || (insn_i == INSN_EBREAK) ||
                            (insn_i == INSN_MRET) || (insn_i == INSN_WFI));
        end else begin
          dec_o.is_csr = 1'b1;
          dec_o.rd_we = 1'b1;
          dec_o.res_sel = RES_CSR;
          dec_o.csr_imm = funct3[F3ModBit];
          dec_o.rs1_en = !funct3[F3ModBit];
          dec_o.csr_op = (funct3[F3OpW-1:0] == F3_CSRRW[F3OpW-1:0]) ? CSR_OP_WRITE :
                         (funct3[F3OpW-1:0] == F3_CSRRS[F3OpW-1:0]) ? CSR_OP_SET : CSR_OP_CLEAR;
          // CSRRW always writes; set and clear write only with a non-zero source field.
          dec_o.csr_we = (funct3[F3OpW-1:0] == F3_CSRRW[F3OpW-1:0]) || (rs1 != '0);
          dec_o.imm = word_t'(rs1);
          // funct3 = 100 is not a CSR instruction.
          dec_o.illegal = (funct3[F3OpW-1:0] == '0) || !csr_known ||
                          (csr_read_only &&
                           ((funct3[F3OpW-1:0] == F3_CSRRW[F3OpW-1:0]) || (rs1 != '0)));
        end
      end
      default: dec_o.illegal = 1'b1;
    endcase
    // A bit-manipulation instruction replaces the base decode of its encoding, which marked it
    // illegal (operands, destination and immediate are those of OP and OP-IMM already). A
    // shift-add is an ALU addition with operand A shifted; a carry-less multiply runs in the
    // multiplier like MUL.
    if (zb_hit) begin
      dec_o.illegal = 1'b0;
      dec_o.alu_op = ALU_ADD;
      dec_o.is_bitmanip = zb_bitmanip;
      dec_o.bm_op = zb_op;
      dec_o.opa_shift = zb_opa_shift;
      dec_o.is_mul = zb_clmul;
      if (zb_clmul) begin
        dec_o.mul_op = mul_op_e'({1'b1, funct3[F3OpW-1:0]});
      end
    end
    if (rvc_illegal_i) begin
      dec_o.illegal = 1'b1;
    end
    // x0 is never a hazard nor written; an illegal instruction reads and writes nothing.
    if (dec_o.illegal) begin
      dec_o.is_bitmanip = 1'b0;
      dec_o.rs1_en = 1'b0;
      dec_o.rs2_en = 1'b0;
      dec_o.rd_we = 1'b0;
      dec_o.is_mem = 1'b0;
      dec_o.is_mul = 1'b0;
      dec_o.is_div = 1'b0;
      dec_o.is_csr = 1'b0;
      dec_o.csr_we = 1'b0;
      dec_o.is_branch = 1'b0;
      dec_o.is_jal = 1'b0;
      dec_o.is_jalr = 1'b0;
      dec_o.cf_kind = CF_NONE;
      dec_o.is_ecall = 1'b0;
      dec_o.is_ebreak = 1'b0;
      dec_o.is_mret = 1'b0;
      dec_o.is_wfi = 1'b0;
    end
    if (dec_o.rs1 == '0) begin
      dec_o.rs1_en = 1'b0;
    end
    if (dec_o.rs2 == '0) begin
      dec_o.rs2_en = 1'b0;
    end
    if (dec_o.rd == '0) begin
      dec_o.rd_we = 1'b0;
    end
  end

  // ------------------------------------------------------------------ assertions
  // From the compute pipeline chapter and the RISC-V specification, for every input value.
`ifndef SYNTHESIS
  logic a_any_unit;
  logic a_any_reg;
  logic a_system;
  logic a_jump;
  logic a_store;
  logic a_fence;
  logic a_atomic;
  logic a_rd_link;
  logic a_rs1_link;
  logic a_shift_add;
  logic a_clmul_op;
  logic a_zb_any;

  assign a_system = dec_o.is_ecall || dec_o.is_ebreak || dec_o.is_mret || dec_o.is_wfi;
  assign a_jump = dec_o.is_jal || dec_o.is_jalr;
  assign a_any_unit = dec_o.is_mem || dec_o.is_mul || dec_o.is_div || dec_o.is_csr ||
                      dec_o.is_branch || a_jump || a_system;
  assign a_any_reg = dec_o.rd_we || dec_o.rs1_en || dec_o.rs2_en || dec_o.csr_we;
  assign a_store = dec_o.is_mem && (dec_o.lsu_op == LSU_STORE);
  assign a_fence = dec_o.is_mem && ((dec_o.lsu_op == LSU_FENCE) || (dec_o.lsu_op == LSU_FENCE_I));
  assign a_atomic = dec_o.is_mem &&
                    ((dec_o.lsu_op == LSU_AMO) || (dec_o.lsu_op == LSU_LR) ||
                     (dec_o.lsu_op == LSU_SC));
  assign a_rd_link = (dec_o.rd == RegRa) || (dec_o.rd == RegT0);
  assign a_rs1_link = (dec_o.rs1 == RegRa) || (dec_o.rs1 == RegT0);
  // A shift-add is an ALU addition of two registers and nothing else.
  assign a_shift_add = (dec_o.alu_op == ALU_ADD) && (dec_o.opa_sel == OPA_RS1) &&
                       !dec_o.opb_imm && !dec_o.is_bitmanip && !a_any_unit;
  assign a_clmul_op = dec_o.mul_op[MulCarryLessBit];
  assign a_zb_any = dec_o.is_bitmanip || (dec_o.opa_shift != '0) || (dec_o.is_mul && a_clmul_op);
`endif

  // At most one unit: load-store unit, multiplier, divider, CSR access, one control-flow kind,
  // one system instruction.
  `IDSCP_ASSERT_FINAL(UnitOneHot0, $onehot0({dec_o.is_mem, dec_o.is_mul, dec_o.is_div,
                                             dec_o.is_csr, dec_o.is_branch, dec_o.is_jal,
                                             dec_o.is_jalr, dec_o.is_ecall, dec_o.is_ebreak,
                                             dec_o.is_mret, dec_o.is_wfi}),
                      "more than one unit selected")
  // An illegal instruction (it traps at W) reads and writes nothing and selects no unit.
  `IDSCP_ASSERT_FINAL(IllegalSelectsNothing,
                      !dec_o.illegal || !(a_any_unit || a_any_reg || (dec_o.cf_kind != CF_NONE)),
                      "an illegal instruction uses a register or a unit")
  `IDSCP_ASSERT_FINAL(RvcIllegalIsIllegal, !rvc_illegal_i || dec_o.illegal,
                      "an illegal compressed instruction is decoded as legal")
  // x0 is never a source hazard nor written.
  `IDSCP_ASSERT_FINAL(NoX0Write, !dec_o.rd_we || (dec_o.rd != '0), "x0 is written")
  `IDSCP_ASSERT_FINAL(NoX0Read,
                      (!dec_o.rs1_en || (dec_o.rs1 != '0)) && (!dec_o.rs2_en || (dec_o.rs2 != '0)),
                      "x0 is a source operand")
  // Instructions without a destination or without a source register.
  `IDSCP_ASSERT_FINAL(NoDestination,
                      !(dec_o.is_branch || a_store || a_fence || a_system) || !dec_o.rd_we,
                      "a branch, store, fence or system instruction writes a register")
  `IDSCP_ASSERT_FINAL(NoSourceOfFence, !a_fence || (!dec_o.rs1_en && !dec_o.rs2_en),
                      "a fence reads a register")
  `IDSCP_ASSERT_FINAL(NoRs2OfLr, !(dec_o.is_mem && (dec_o.lsu_op == LSU_LR)) || !dec_o.rs2_en,
                      "LR reads rs2")
  `IDSCP_ASSERT_FINAL(NoRs1OfCsrImm, !(dec_o.is_csr && dec_o.csr_imm) || !dec_o.rs1_en,
                      "an immediate CSR instruction reads rs1")
  // Memory accesses are at most a word; AMO, LR and SC are words.
  `IDSCP_ASSERT_FINAL(MemSizeLegal, !dec_o.is_mem || (dec_o.mem_size <= SizeWord),
                      "access wider than a word")
  `IDSCP_ASSERT_FINAL(AtomicIsWord, !a_atomic || (dec_o.mem_size == SizeWord),
                      "AMO, LR or SC not a word access")
  // Writes to read-only CSRs are illegal; dcsr and dpc are reachable only by debug access.
  `IDSCP_ASSERT_FINAL(
      NoReadOnlyCsrWrite,
      !(dec_o.is_csr && dec_o.csr_we) || (dec_o.csr_addr[CsrAddrW-1:CsrAccessLsb] != CsrAccessRo),
      "a read-only CSR is written")
  `IDSCP_ASSERT_FINAL(
      NoDebugCsr, !dec_o.is_csr || ((dec_o.csr_addr != CSR_DCSR) && (dec_o.csr_addr != CSR_DPC)),
      "dcsr or dpc reached by an instruction")
  // Control-flow kind: CF_CALL when rd is x1/x5 (JAL, JALR), CF_RET when a JALR has rs1 x1/x5
  // and rd x0, CF_BRANCH for a branch, CF_NONE for everything else.
  `IDSCP_ASSERT_FINAL(CfKindOfBranch, dec_o.is_branch == (dec_o.cf_kind == CF_BRANCH),
                      "control-flow kind of a branch")
  `IDSCP_ASSERT_FINAL(CfKindOfCall, (dec_o.cf_kind == CF_CALL) == (a_jump && a_rd_link),
                      "control-flow kind of a call")
  `IDSCP_ASSERT_FINAL(
      CfKindOfRet, (dec_o.cf_kind == CF_RET) == (dec_o.is_jalr && (dec_o.rd == '0) && a_rs1_link),
      "control-flow kind of a return")
  `IDSCP_ASSERT_FINAL(
      CfKindOfJump,
      ((dec_o.cf_kind != CF_JAL) || dec_o.is_jal) && ((dec_o.cf_kind != CF_JALR) || dec_o.is_jalr),
      "control-flow kind of a jump")
  `IDSCP_ASSERT_FINAL(CfKindNone, (dec_o.is_branch || a_jump) || (dec_o.cf_kind == CF_NONE),
                      "control-flow kind of an instruction that is not a branch or jump")
  // Results: the link address of JAL and JALR, the old CSR value of a CSR instruction.
  `IDSCP_ASSERT_FINAL(LinkResult, !a_jump || (dec_o.res_sel == RES_LINK),
                      "a jump does not write its link address")
  `IDSCP_ASSERT_FINAL(CsrResult, !dec_o.is_csr || (dec_o.res_sel == RES_CSR),
                      "a CSR instruction does not write the old CSR value")
  // Bit manipulation: one class at a time (X-stage unit, shift-add, carry-less multiply), and
  // nothing of it without ZbEn.
  `IDSCP_ASSERT_FINAL(BitmanipNotMul, !(dec_o.is_bitmanip && dec_o.is_mul),
                      "a bit-manipulation instruction selects the multiplier")
  `IDSCP_ASSERT_FINAL(ShiftOnlyAdd, (dec_o.opa_shift == '0) || a_shift_add,
                      "a shifted operand A on an instruction that is not a shift-add")
  `IDSCP_ASSERT_FINAL(ClmulOpKnown,
                      !a_clmul_op || (dec_o.mul_op inside {MUL_CLMUL, MUL_CLMULR, MUL_CLMULH}),
                      "carry-less multiplier operation out of range")
  `IDSCP_ASSERT_FINAL(NoZbWithoutZbEn, ZbEn || !a_zb_any,
                      "a bit-manipulation instruction decoded without the extensions")
  `IDSCP_ASSERT_FINAL(DecodeKnown, $isunknown({insn_i, rvc_illegal_i}) || !$isunknown(dec_o),
                      "unknown decode of a known instruction")

endmodule
