// idscp_cp_pkg: types private to the compute pipeline (stages D, X, M, W).
// Decoded instruction, the D/X pipeline register and the X/M and M/W pipeline registers. Hart
// indices inside the pipeline are h = hart id - 1, sized for the largest configuration.
package idscp_cp_pkg;

  import idscp_pkg::*;
  import idscp_cmp_pkg::*;

  localparam int unsigned HartIdxW = $clog2(idscp_cfg_pkg::MaxCmpHarts);
  typedef logic [HartIdxW-1:0] hart_idx_t;
  localparam int unsigned RegIdxW = 5;
  typedef logic [RegIdxW-1:0] reg_idx_t;

  // Fields of a 32-bit instruction: the R-type layout of the RISC-V unprivileged specification.
  typedef struct packed {
    logic [6:0] funct7;
    reg_idx_t   rs2;
    reg_idx_t   rs1;
    logic [2:0] funct3;
    reg_idx_t   rd;
    logic [6:0] opcode;
  } insn_fields_t;

  // funct7 of ADD, SLL, SRL, XOR, OR and AND (and their immediate forms).
  localparam logic [6:0] F7Base = 7'b0000000;

  // mtvec: bit 0 selects vectored mode; BASE is bits [XLen-1:2] in direct mode and bits
  // [XLen-1:7] in vectored mode, so that BASE + 4 * cause (5-bit cause) is a bit merge.
  localparam int unsigned MtvecModeBit = 0;
  localparam int unsigned MtvecBaseLsb = 2;
  localparam int unsigned MtvecVecBaseLsb = 7;

  // Access size of a memory instruction (log2 of the bytes, as lsu_req_t.size); 3 is not an
  // RV32 access size.
  localparam logic [1:0] SizeByte = 2'd0;
  localparam logic [1:0] SizeHalf = 2'd1;
  localparam logic [1:0] SizeWord = 2'd2;

  typedef enum logic [3:0] {
    ALU_ADD  = 4'd0,
    ALU_SUB  = 4'd1,
    ALU_SLL  = 4'd2,
    ALU_SLT  = 4'd3,
    ALU_SLTU = 4'd4,
    ALU_XOR  = 4'd5,
    ALU_SRL  = 4'd6,
    ALU_SRA  = 4'd7,
    ALU_OR   = 4'd8,
    ALU_AND  = 4'd9
  } alu_op_e;

  typedef enum logic [1:0] {
    OPA_RS1  = 2'd0,
    OPA_PC   = 2'd1,
    OPA_ZERO = 2'd2
  } opa_sel_e;

  // Result of an X-stage instruction.
  typedef enum logic [1:0] {
    RES_ALU  = 2'd0,
    RES_LINK = 2'd1,  // pc + length (JAL, JALR)
    RES_CSR  = 2'd2,  // old CSR value
    RES_OPA  = 2'd3   // operand A unchanged (completions)
  } res_sel_e;

  // Operations of the two-stage multiplier: bit 2 selects the carry-less product (Zbc), bits
  // [1:0] are funct3[1:0] of the instruction.
  localparam int unsigned MulCarryLessBit = 2;
  typedef enum logic [2:0] {
    MUL_MUL    = 3'd0,
    MUL_MULH   = 3'd1,
    MUL_MULHSU = 3'd2,
    MUL_MULHU  = 3'd3,
    MUL_CLMUL  = 3'd5,  // bits [31:0] of the carry-less product
    MUL_CLMULR = 3'd6,  // bits [62:31]
    MUL_CLMULH = 3'd7   // bits [63:32]
  } mul_op_e;

  // X-stage bit-manipulation operations (Zbb, Zbs) of idscp_cp_bitmanip. sh1add, sh2add and
  // sh3add are ALU additions with a shifted operand A (dec_t.opa_shift); the carry-less
  // multiplies are multiplier operations.
  typedef enum logic [4:0] {
    BM_ANDN  = 5'd0,
    BM_ORN   = 5'd1,
    BM_XNOR  = 5'd2,
    BM_CLZ   = 5'd3,
    BM_CTZ   = 5'd4,
    BM_CPOP  = 5'd5,
    BM_MIN   = 5'd6,
    BM_MINU  = 5'd7,
    BM_MAX   = 5'd8,
    BM_MAXU  = 5'd9,
    BM_SEXTB = 5'd10,
    BM_SEXTH = 5'd11,
    BM_ZEXTH = 5'd12,
    BM_ROL   = 5'd13,
    BM_ROR   = 5'd14,  // ror and rori
    BM_ORCB  = 5'd15,
    BM_REV8  = 5'd16,
    BM_BCLR  = 5'd17,  // bclr and bclri
    BM_BSET  = 5'd18,
    BM_BINV  = 5'd19,
    BM_BEXT  = 5'd20
  } bitmanip_op_e;

  // The bit-manipulation encodings (F7Zb*, F3Zb*, Rs2Zb*) are in idscp_cmp_pkg, shared with the
  // front end's predecode.

  // Shift left of operand A of sh1add, sh2add, sh3add: 1, 2 or 3 bits.
  localparam int unsigned OpaShiftW = 2;

  // misa of a compute hart with the bit-manipulation extensions: bit 1 (B) is set, since Zba,
  // Zbb and Zbs together form the B extension (Zbc has no misa bit).
  localparam logic [31:0] MisaBitB = 32'h0000_0002;

  typedef enum logic [1:0] {
    DIV_DIV  = 2'd0,
    DIV_DIVU = 2'd1,
    DIV_REM  = 2'd2,
    DIV_REMU = 2'd3
  } div_op_e;

  typedef enum logic [1:0] {
    CSR_OP_WRITE = 2'd0,
    CSR_OP_SET   = 2'd1,
    CSR_OP_CLEAR = 2'd2
  } csr_op_e;

  typedef struct packed {
    logic                 illegal;
    reg_idx_t             rs1;
    reg_idx_t             rs2;
    reg_idx_t             rd;
    logic                 rs1_en;        // rs1 is read (and not x0)
    logic                 rs2_en;
    logic                 rd_we;         // rd is written (and not x0)
    alu_op_e              alu_op;
    opa_sel_e             opa_sel;
    logic [OpaShiftW-1:0] opa_shift;     // operand A = rs1 << opa_shift (sh1add, sh2add, sh3add)
    logic                 is_bitmanip;   // result from the X-stage bit-manipulation unit
    bitmanip_op_e         bm_op;
    logic                 opb_imm;       // operand B is the immediate
    res_sel_e             res_sel;
    word_t                imm;
    logic                 is_branch;
    logic                 is_jal;
    logic                 is_jalr;
    cf_kind_e             cf_kind;
    logic [2:0]           funct3;
    logic                 is_mem;        // goes to the load-store unit
    lsu_op_e              lsu_op;
    logic [1:0]           mem_size;
    logic                 mem_unsigned;
    amo_op_e              amo;
    logic                 is_mul;
    mul_op_e              mul_op;
    logic                 is_div;
    div_op_e              div_op;
    logic                 is_csr;
    csr_op_e              csr_op;
    logic                 csr_imm;       // source is the 5-bit immediate in the rs1 field
    logic                 csr_we;        // the CSR is written
    logic [11:0]          csr_addr;
    logic                 is_ecall;
    logic                 is_ebreak;
    logic                 is_mret;
    logic                 is_wfi;
  } dec_t;

  // D/X register. A completion (cpl = 1) carries its value in rs1_val, the store data in rs2_val
  // and the parked access's address in dec.imm.
  typedef struct packed {
    logic                        valid;
    logic                        cpl;
    logic                        cpl_fault;
    idscp_riscv_pkg::exc_cause_e cpl_cause;
    hart_idx_t                   hidx;
    addr_t                       pc;
    word_t                       insn;
    logic                        compressed;
    logic                        pred_taken;
    addr_t                       pred_target;
    logic [GhrW-1:0]             ghr;
    logic [RasPtrW-1:0]          ras_ptr;
    logic                        fetch_error;
    logic                        fault_hi;     // the fetch error is on the second half only
    dec_t                        dec;
    word_t                       rs1_val;
    word_t                       rs2_val;
    logic                        par_err;      // parity error on a source read from the array
    reg_idx_t                    par_reg;
  } dx_t;

  // Writable machine CSRs of a hart (the CSR part of a checkpoint): copied from the trailing to
  // the leading hart of a redundant-thread pair by a rollback.
  typedef struct packed {
    logic  mie_bit;
    logic  mpie;
    word_t mie;
    addr_t mtvec;
    addr_t mepc;
    word_t mcause;
    word_t mtval;
    word_t mscratch;
  } csr_ckpt_t;

  // X/M and M/W registers.
  typedef struct packed {
    logic                        valid;       // live instruction or completion
    logic                        lsu_wait;    // a request was accepted: its response arrives in W
    logic                        cpl;
    hart_idx_t                   hidx;
    addr_t                       pc;
    word_t                       insn;
    logic                        compressed;
    addr_t                       npc;         // architectural next PC (branch resolved)
    reg_idx_t                    rd;
    logic                        rd_we;
    word_t                       result;
    logic                        is_load;     // result comes from the LSU response in W
    logic                        is_mem;
    lsu_op_e                     lsu_op;
    amo_op_e                     amo;         // AMO function (retire record of an AMO)
    addr_t                       mem_addr;
    word_t                       mem_wdata;
    logic [3:0]                  mem_be;
    logic                        exc;
    idscp_riscv_pkg::exc_cause_e cause;
    word_t                       tval;
    logic                        trig_halt;   // trigger with action halt
    logic                        is_ebreak;
    logic                        par_err;
    reg_idx_t                    par_reg;
    logic                        is_mul;
    logic                        is_div;
    logic                        is_csr;
    logic                        csr_we;
    logic [11:0]                 csr_addr;
    word_t                       csr_wdata;
    logic                        is_mret;
    logic                        is_wfi;
    logic                        is_fence_i;
  } ex_t;

endpackage
