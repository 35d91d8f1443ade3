// idscp_cc_id: decode stage of the control core (ID) and the decode/execute pipeline register.
// Function: decodes the instruction register, reads two source registers, detects hazards and
// interlocks, and computes pc + imm (branch/JAL target, AUIPC) and pc + length. Sources are
// bypassed from execute when its result is ready there (ALU, link, AUIPC, finished multiply/
// divide) and from writeback in the cycle it writes; any other dependency on an older
// instruction (load, CSR read, unfinished multiply/divide, writeback still waiting) stalls.
// Execute triggers are compared against the pc here (32-bit masked compares). A load whose base
// register is not produced in execute and whose address (a second adder, rs1 + imm) is an
// aligned TCM address has its read requested from here (early load): the request register of
// the LSU is loaded when the load moves to execute, so the TCM answers while the load is in
// writeback. The base comes from the register file or from a writeback result held in a flop
// (never from a bypass after an adder), so the path is one adder plus the region compare.
// Prediction: fetch's predecode has restarted fetch at the target of a JAL or backward branch
// (ir.predicted); decode carries the prediction to execute, which corrects a wrong one.
// Latency: one cycle (IR to the idex register); stalls hold the IR.
`include "idscp_assert.svh"

module idscp_cc_id #(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain
) (
    input logic clk_i,
    input logic rst_ni,
    // Instruction register
    input logic ir_valid_i,
    input idscp_cc_pkg::ir_t ir_i,
    output logic ir_taken_o,
    // Register file read ports
    output idscp_cc_pkg::reg_idx_t rf_raddr_a_o,
    input idscp_pkg::word_t rf_rdata_a_i,
    output idscp_cc_pkg::reg_idx_t rf_raddr_b_o,
    input idscp_pkg::word_t rf_rdata_b_i,
    // Execute stage state (hazards, bypass) and acceptance
    input logic ex_valid_i,
    input logic ex_rd_we_i,
    input idscp_cc_pkg::reg_idx_t ex_rd_i,
    input logic ex_fwd_ok_i,
    input idscp_pkg::word_t ex_fwd_data_i,
    input logic ex_ready_i,
    // Writeback stage state
    input logic wb_valid_i,
    input logic wb_rd_we_i,
    input idscp_cc_pkg::reg_idx_t wb_rd_i,
    input logic wb_write_i,  // writes rd this cycle
    input idscp_pkg::word_t wb_wdata_i,
    input idscp_pkg::word_t wb_result_i,  // writeback result flop (not load or CSR data)
    input logic wb_result_ok_i,  // the writeback result is the value rd gets
    input logic wb_raw_i,  // the writeback data is a TCM load's raw word (speculative)
    // Replay of that load (from flops): decode holds, and an operand of the instruction in
    // execute that came from the raw word takes the corrected data
    input logic replay_i,
    input idscp_pkg::word_t replay_data_i,
    // Early load request (LSU request register) and the conditions that allow it
    input logic early_free_i,  // the request register takes a load at this edge
    input logic early_allow_i,  // no WFI, FENCE or FENCE.I ahead (they can hold writeback)
    output logic early_load_o,
    output logic early_wr_o,  // write the request register's address (valid: early_load_o)
    output idscp_pkg::addr_t early_addr_o,
    output idscp_cc_pkg::mem_size_e early_size_o,
    // Redirects of older stages: any drops the IR; a writeback redirect also kills execute
    input logic flush_i,
    input logic wb_flush_i,
    // Debug triggers
    input idscp_pkg::dbg_trigger_t [idscp_pkg::NumTriggers-1:0] trig_i,
    // Decode/execute register
    output logic idex_valid_o,
    output idscp_cc_pkg::idex_t idex_o,
    // Voter disagreement
    output logic tmr_err_o
);

  import idscp_pkg::*;
  import idscp_cc_pkg::*;

  `IDSCP_STATIC_ASSERT(g_cfg_check, idscp_cfg_pkg::cfg_check(Cfg), "idscp_cc_id: illegal Cfg")

  dec_t dec_raw;
  dec_t dec;

  idscp_cc_decoder #(
      .Cfg(Cfg)
  ) u_decoder (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .insn_i(ir_i.insn),
      .dec_o (dec_raw)
  );

  // A fetch fault carries no instruction; a reserved compressed encoding is illegal.
  always_comb begin
    dec = dec_raw;
    if (ir_i.fetch_fault) begin
      dec = '0;
    end else if (ir_i.rvc_illegal) begin
      dec = '0;
      dec.illegal = 1'b1;
    end
  end

  // Operand read with bypass and interlock.
  logic ex_match_a;
  logic ex_match_b;
  logic wb_match_a;
  logic wb_match_b;
  logic stall_a;
  logic stall_b;
  logic stall;
  word_t rs1_val;
  word_t rs2_val;

  // The register file is read at the instruction's source fields (the expanded form has them at
  // fixed bits); the decoded enables and fields select the read data below.
  reg_idx_t rs1_f;
  reg_idx_t rs2_f;

  assign rs1_f = ir_i.insn[15+:RegIdxW];
  assign rs2_f = ir_i.insn[20+:RegIdxW];
  assign rf_raddr_a_o = rs1_f;
  assign rf_raddr_b_o = rs2_f;
  assign ex_match_a = ex_valid_i && ex_rd_we_i && (ex_rd_i == dec.rs1);
  assign ex_match_b = ex_valid_i && ex_rd_we_i && (ex_rd_i == dec.rs2);
  assign wb_match_a = wb_valid_i && wb_rd_we_i && (wb_rd_i == dec.rs1);
  assign wb_match_b = wb_valid_i && wb_rd_we_i && (wb_rd_i == dec.rs2);
  assign stall_a = dec.rs1_re && (dec.rs1 != '0) &&
                   (ex_match_a ? !ex_fwd_ok_i : (wb_match_a && !wb_write_i));
  assign stall_b = dec.rs2_re && (dec.rs2 != '0) &&
                   (ex_match_b ? !ex_fwd_ok_i : (wb_match_b && !wb_write_i));
  assign stall = stall_a || stall_b;

  always_comb begin
    rs1_val = rf_rdata_a_i;
    if (!dec.rs1_re || (dec.rs1 == '0)) begin
      rs1_val = '0;
    end else if (ex_match_a) begin
      rs1_val = ex_fwd_data_i;
    end else if (wb_match_a) begin
      rs1_val = wb_wdata_i;
    end
  end

  always_comb begin
    rs2_val = rf_rdata_b_i;
    if (!dec.rs2_re || (dec.rs2 == '0)) begin
      rs2_val = '0;
    end else if (ex_match_b) begin
      rs2_val = ex_fwd_data_i;
    end else if (wb_match_b) begin
      rs2_val = wb_wdata_i;
    end
  end

  // pc-relative adders. For a fetch fault pc_imm carries the faulting address.
  word_t pc_offset;
  addr_t pc_imm;
  addr_t pc_next;

  assign pc_offset = ir_i.fetch_fault ? (ir_i.fault_hi ? word_t'(2) : '0) : dec.imm;
  assign pc_imm = ir_i.pc + pc_offset;
  assign pc_next = ir_i.pc + (ir_i.compressed ? addr_t'(2) : addr_t'(4));

  // Execute triggers: the lowest-numbered matching trigger selects the action.
  logic [NumTriggers-1:0] trig_hit;
  logic trig_halt;

  always_comb begin
    for (int unsigned i = 0; i < NumTriggers; i++) begin
      trig_hit[i] = trig_i[i].exec && (((ir_i.pc ^ trig_i[i].addr) & ~trig_i[i].mask) == '0);
    end
  end

  always_comb begin
    trig_halt = 1'b0;
    for (int i = NumTriggers - 1; i >= 0; i--) begin
      if (trig_hit[i]) begin
        trig_halt = trig_i[i].action_halt;
      end
    end
  end

  // Early load address: rs1 + imm beside the bypass network.
  localparam logic [TcmWindowBits:0] ItcmLimit = (TcmWindowBits + 1)'(Cfg.itcm_bytes);
  localparam logic [TcmWindowBits:0] DtcmLimit = (TcmWindowBits + 1)'(Cfg.dtcm_bytes);

  word_t agu_base;
  addr_t agu_addr;
  region_e agu_region;
  logic agu_tcm;
  logic agu_aligned;
  logic early_src_ok;
  logic early;

  // The base from the rs1 field (a load's rs1 is the field), beside the decoder.
  logic wb_match_f;

  assign wb_match_f = wb_valid_i && wb_rd_we_i && (wb_rd_i == rs1_f);
  always_comb begin
    agu_base = rf_rdata_a_i;
    if (rs1_f == '0) begin
      agu_base = '0;
    end else if (wb_match_f) begin
      agu_base = wb_result_i;
    end
  end

  assign agu_addr   = agu_base + dec.imm;
  assign agu_region = decode_region(agu_addr);
  always_comb begin
    unique case (agu_region)
      REGION_ITCM: agu_tcm = ({1'b0, agu_addr[TcmWindowBits-1:0]} < ItcmLimit);
      REGION_DTCM: agu_tcm = ({1'b0, agu_addr[TcmWindowBits-1:0]} < DtcmLimit);
      default:     agu_tcm = 1'b0;
    endcase
  end
  always_comb begin
    unique case (mem_size_e'(dec.funct3[1:0]))
      MEM_SIZE_B: agu_aligned = 1'b1;
      MEM_SIZE_H: agu_aligned = !agu_addr[0];
      default:    agu_aligned = (agu_addr[1:0] == 2'b00);
    endcase
  end

  // A base produced in execute, or by a load or CSR read in writeback, is not used here.
  assign early_src_ok = (dec.rs1 == '0) || (!ex_match_a && (!wb_match_a || wb_result_ok_i));
  assign early = dec.load && early_src_ok && agu_tcm && agu_aligned && early_free_i &&
                 early_allow_i;
  assign early_addr_o = agu_addr;
  assign early_size_o = mem_size_e'(dec.funct3[1:0]);

  // Static prediction, made by fetch's predecode: JAL always, a conditional branch when it
  // jumps backward. Decode confirms it with the full decoder (assertions below); execute
  // corrects a prediction of an encoding that decodes as illegal.
  logic predict;

  assign predict = dec.jal || (dec.branch && dec.imm[XLen-1]);

  // Pipeline register.
  logic id_fire;
  logic idex_valid_d;
  logic idex_valid_q;
  idex_t idex_d;
  idex_t idex_q;
  logic [1:0] err;

  // The instruction buffer's take does not wait for the redirect of older stages: a redirect
  // of this cycle restarts the buffer in the next (registered in fetch), so an entry taken now
  // is dropped with it, and the redirect's decision does not reach the buffer's control.
  logic take;

  assign take = ir_valid_i && !stall && ex_ready_i && !replay_i;
  assign id_fire = take && !flush_i;
  assign ir_taken_o = take;
  assign early_load_o = id_fire && early;
  // The address register is written for any load in decode while it is free, so that its
  // enable waits for neither the range check after the adder nor the completion chain.
  assign early_wr_o = ir_valid_i && dec.load && early_free_i;

  always_comb begin
    idex_valid_d = idex_valid_q && !ex_ready_i;
    if (id_fire) begin
      idex_valid_d = 1'b1;
    end
    // An execute redirect keeps its own instruction in execute; a writeback redirect kills it.
    if (wb_flush_i) begin
      idex_valid_d = 1'b0;
    end
  end

  always_comb begin
    idex_d.pc = ir_i.pc;
    idex_d.raw = ir_i.raw;
    idex_d.compressed = ir_i.compressed;
    idex_d.dec = dec;
    idex_d.rs1_val = rs1_val;
    idex_d.rs2_val = rs2_val;
    idex_d.pc_imm = pc_imm;
    idex_d.pc_next = pc_next;
    idex_d.fetch_fault = ir_i.fetch_fault;
    idex_d.trig_exec = |trig_hit;
    idex_d.trig_exec_halt = trig_halt;
    idex_d.early = early;
    idex_d.predicted = ir_i.predicted;
    idex_d.raw_a = dec.rs1_re && (dec.rs1 != '0) && !ex_match_a && wb_match_a && wb_raw_i;
    idex_d.raw_b = dec.rs2_re && (dec.rs2 != '0) && !ex_match_b && wb_match_b && wb_raw_i;
    // Replay: execute holds its instruction; operands taken from the raw word are replaced.
    if (replay_i) begin
      idex_d = idex_q;
      idex_d.raw_a = 1'b0;
      idex_d.raw_b = 1'b0;
      if (idex_q.raw_a) idex_d.rs1_val = replay_data_i;
      if (idex_q.raw_b) idex_d.rs2_val = replay_data_i;
    end
  end

  idscp_tmr_reg #(
      .Width(1)
  ) u_idex_valid_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(1'b1),
      .d_i(idex_valid_d),
      .q_o(idex_valid_q),
      .err_o(err[0])
  );
  idscp_tmr_reg #(
      .Width($bits(idex_t))
  ) u_idex_q (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .en_i(take || replay_i),
      .d_i(idex_d),
      .q_o(idex_q),
      .err_o(err[1])
  );

  assign idex_valid_o = idex_valid_q;
  assign idex_o = idex_q;
  assign tmr_err_o = |err;

  `IDSCP_ASSERT(NoFireOnStall, id_fire |-> !stall, clk_i, rst_ni)
  // Execute does not take a new instruction in a replay cycle (writeback holds it).
  `IDSCP_ASSERT(ReplayHoldsExecute, replay_i |-> !ex_ready_i || !idex_valid_q, clk_i, rst_ni)
  // Decode confirms fetch's predecode: the same jumps, the same target.
  `IDSCP_ASSERT(PredictOnlyJumps, (ir_valid_i && ir_i.predicted && !dec.illegal) |-> predict,
                clk_i, rst_ni)
  `IDSCP_ASSERT(PredictEveryJump, (ir_valid_i && predict) |-> ir_i.predicted, clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(IdexKnown, idex_valid_q ? idex_q : '0, clk_i, rst_ni)

endmodule
