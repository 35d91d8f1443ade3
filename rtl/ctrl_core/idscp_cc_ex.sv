// idscp_cc_ex: execute stage of the control core (EX) and the execute/writeback register.
// Function: ALU, branch resolution, JAL/JALR targets, data address generation (the ALU adder)
// and the iterative multiply/divide unit. A taken branch or jump redirects fetch once, in its
// first execute cycle, independent of writeback back-pressure; the younger instruction in decode
// is flushed in that cycle. Load/store triggers are compared against the data address here and
// their match travels to writeback in the execute/writeback register. The instruction moves to
// writeback when its result is ready and writeback accepts it. Store data and CSR operands pass
// through.
// Latency: one cycle for everything except multiply/divide (35 cycles in execute).
`include "idscp_assert.svh"

module idscp_cc_ex #(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain
) (
    input logic clk_i,
    input logic rst_ni,
    // Decode/execute register
    input logic idex_valid_i,
    input idscp_cc_pkg::idex_t idex_i,
    output logic ex_ready_o,  // execute accepts a new instruction
    // Hazard and bypass information for decode
    output logic fwd_ok_o,
    output idscp_pkg::word_t fwd_data_o,
    // A multiply/divide in execute has started (writeback defers a debug halt, see idscp_cc_wb)
    output logic md_busy_o,
    // Redirect of a taken branch or jump
    output logic redirect_valid_o,
    output idscp_pkg::addr_t redirect_pc_o,
    // Debug triggers (load/store address match)
    input idscp_pkg::dbg_trigger_t [idscp_pkg::NumTriggers-1:0] trig_i,
    // Writeback acceptance and flush; replay of a load (operands being replaced: no redirect, no
    // multiply/divide start in this cycle)
    input logic wb_ready_i,
    input logic hold_i,
    input logic flush_i,
    // Execute/writeback register
    output logic exwb_valid_o,
    output idscp_cc_pkg::exwb_t exwb_o,
    // Voter disagreement
    output logic tmr_err_o
);

  import idscp_pkg::*;
  import idscp_riscv_pkg::*;
  import idscp_cc_pkg::*;

  `IDSCP_STATIC_ASSERT(g_cfg_check, idscp_cfg_pkg::cfg_check(Cfg), "idscp_cc_ex: illegal Cfg")

  dec_t dec;
  word_t alu_b;
  word_t alu_result;
  logic eq;
  logic lt;
  logic ltu;
  logic br_cond;
  logic taken;
  addr_t target;
  logic md_done;
  word_t md_result;
  logic ex_done;
  logic ex_advance;
  word_t result;
  logic [3:0] err;

  assign dec   = idex_i.dec;
  assign alu_b = dec.use_imm ? dec.imm : idex_i.rs2_val;

  idscp_cc_alu #(
      .Cfg(Cfg)
  ) u_alu (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .a_i     (idex_i.rs1_val),
      .b_i     (alu_b),
      .op_i    (dec.alu_op),
      .result_o(alu_result),
      .eq_o    (eq),
      .lt_o    (lt),
      .ltu_o   (ltu)
  );

  always_comb begin
    unique case (dec.funct3)
      F3_BEQ:  br_cond = eq;
      F3_BNE:  br_cond = !eq;
      F3_BLT:  br_cond = lt;
      F3_BGE:  br_cond = !lt;
      F3_BLTU: br_cond = ltu;
      F3_BGEU: br_cond = !ltu;
      default: br_cond = 1'b0;
    endcase
  end

  assign taken  = (dec.branch && br_cond) || dec.jal || dec.jalr;
  assign target = dec.jalr ? {alu_result[XLen-1:1], 1'b0} : idex_i.pc_imm;

  idscp_cc_muldiv #(
      .Cfg(Cfg)
  ) u_muldiv (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (idex_valid_i && dec.muldiv && !hold_i),
      .op_i     (dec.funct3),
      .a_i      (idex_i.rs1_val),
      .b_i      (idex_i.rs2_val),
      .ack_i    (ex_advance && dec.muldiv),
      .kill_i   (flush_i),
      .done_o   (md_done),
      .busy_o   (md_busy_o),
      .result_o (md_result),
      .tmr_err_o(err[0])
  );

  assign ex_done = !dec.muldiv || md_done;
  assign ex_advance = idex_valid_i && ex_done && wb_ready_i && !flush_i;
  // Decode's take does not wait for the writeback flush: a flush kills what it loads (the
  // decode/execute valid), so the flush's decision does not reach the take and its fan-out.
  assign ex_ready_o = !idex_valid_i || (ex_done && wb_ready_i);

  always_comb begin
    unique case (dec.res_sel)
      RES_PC_IMM: result = idex_i.pc_imm;
      RES_LINK:   result = idex_i.pc_next;
      RES_MULDIV: result = md_result;
      default:    result = alu_result;  // ALU result or load/store address
    endcase
  end

  assign fwd_ok_o = (dec.res_sel == RES_ALU) || (dec.res_sel == RES_PC_IMM) ||
                    (dec.res_sel == RES_LINK) || ((dec.res_sel == RES_MULDIV) && md_done);
  assign fwd_data_o = result;

  // Load/store triggers on the data byte address (the ALU adder's sum): the lowest-numbered
  // matching trigger selects the action. Matched here so that writeback's first-cycle decision,
  // which feeds the completion chain into fetch, takes the match from a flop rather than from
  // the trigger inputs and a 32-bit masked compare.
  logic [NumTriggers-1:0] trig_ls_hit;
  logic trig_ls_halt;

  always_comb begin
    for (int unsigned i = 0; i < NumTriggers; i++) begin
      trig_ls_hit[i] = ((dec.load && trig_i[i].load) || (dec.store && trig_i[i].store)) &&
                       (((alu_result ^ trig_i[i].addr) & ~trig_i[i].mask) == '0);
    end
  end

  always_comb begin
    trig_ls_halt = 1'b0;
    for (int i = NumTriggers - 1; i >= 0; i--) begin
      if (trig_ls_hit[i]) begin
        trig_ls_halt = trig_i[i].action_halt;
      end
    end
  end

  // Redirect once per instruction, in its first cycle in execute, when decode's prediction
  // (taken for JAL and backward branches, not taken otherwise) was wrong.
  logic redirected_d;
  logic redirected_q;
  logic mispredict;

  assign mispredict = (taken != idex_i.predicted);
  assign redirect_valid_o = idex_valid_i && mispredict && !redirected_q && !hold_i;
  assign redirect_pc_o = taken ? target : idex_i.pc_next;

  always_comb begin
    redirected_d = redirected_q;
    if (redirect_valid_o) begin
      redirected_d = 1'b1;
    end
    if (ex_advance || flush_i) begin
      redirected_d = 1'b0;
    end
  end

  // Execute/writeback register.
  logic  exwb_valid_d;
  logic  exwb_valid_q;
  exwb_t exwb_d;
  exwb_t exwb_q;

  always_comb begin
    exwb_valid_d = exwb_valid_q && !wb_ready_i;
    if (ex_advance) begin
      exwb_valid_d = 1'b1;
    end
    if (flush_i) begin
      exwb_valid_d = 1'b0;
    end
  end

  always_comb begin
    exwb_d.pc = idex_i.pc;
    exwb_d.raw = idex_i.raw;
    exwb_d.compressed = idex_i.compressed;
    exwb_d.npc = taken ? target : idex_i.pc_next;
    exwb_d.illegal = dec.illegal;
    exwb_d.fetch_fault = idex_i.fetch_fault;
    exwb_d.fault_addr = idex_i.pc_imm;
    exwb_d.trig_exec = idex_i.trig_exec;
    exwb_d.trig_exec_halt = idex_i.trig_exec_halt;
    exwb_d.trig_ls = |trig_ls_hit;
    exwb_d.trig_ls_halt = trig_ls_halt;
    exwb_d.rd_we = dec.rd_we;
    exwb_d.rd = dec.rd;
    exwb_d.res_sel = dec.res_sel;
    exwb_d.result = result;
    exwb_d.sdata = (dec.csr_op != CSR_OP_NONE) ? (dec.csr_imm ? dec.imm : idex_i.rs1_val) :
                   idex_i.rs2_val;
    exwb_d.load = dec.load;
    exwb_d.store = dec.store;
    exwb_d.mem_size = mem_size_e'(dec.funct3[1:0]);
    exwb_d.mem_unsigned = dec.funct3[2];
    exwb_d.csr_op = dec.csr_op;
    exwb_d.csr_we = dec.csr_we;
    exwb_d.ecall = dec.ecall;
    exwb_d.ebreak = dec.ebreak;
    exwb_d.mret = dec.mret;
    exwb_d.wfi = dec.wfi;
    exwb_d.fence_i = dec.fence_i;
    exwb_d.early = idex_i.early;
  end

  idscp_tmr_reg #(
      .Width(1)
  ) u_redirected_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(redirected_d),
      .q_o(redirected_q),
      .err_o(err[1])
  );
  idscp_tmr_reg #(
      .Width(1)
  ) u_exwb_valid_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(exwb_valid_d),
      .q_o(exwb_valid_q),
      .err_o(err[2])
  );
  idscp_tmr_reg #(
      .Width($bits(exwb_t))
  ) u_exwb_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(ex_advance),
      .d_i(exwb_d),
      .q_o(exwb_q),
      .err_o(err[3])
  );

  // Source register fields are used in decode only, the raw-operand flags by decode's replay.
  logic unused_ex;
  assign unused_ex = ^{dec.rs1_re, dec.rs1, dec.rs2_re, dec.rs2, idex_i.raw_a, idex_i.raw_b};

  assign exwb_valid_o = exwb_valid_q;
  assign exwb_o = exwb_q;
  assign tmr_err_o = |err;

  `IDSCP_ASSERT(RedirectOnMispredict, redirect_valid_o |-> mispredict, clk_i, rst_ni)
  `IDSCP_ASSERT(HoldNoAdvance, hold_i |-> !ex_advance, clk_i, rst_ni)
  `IDSCP_ASSERT(JalPredicted, (idex_valid_i && dec.jal) |-> idex_i.predicted, clk_i, rst_ni)
  `IDSCP_ASSERT(TargetHalfwordAligned, redirect_valid_o |-> !redirect_pc_o[0], clk_i, rst_ni)
  `IDSCP_ASSERT(TrigLsOnlyLoadStore, (idex_valid_i && (|trig_ls_hit)) |-> (dec.load || dec.store),
                clk_i, rst_ni)
  `IDSCP_ASSERT(EarlyIsLoad, (idex_valid_i && idex_i.early) |-> dec.load, clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(ExwbKnown, exwb_valid_q ? exwb_q : '0, clk_i, rst_ni)

endmodule
