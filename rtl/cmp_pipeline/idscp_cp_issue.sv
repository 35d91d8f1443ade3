// idscp_cp_issue: stage D of the compute pipeline: decode of every hart's head, hazard check,
// round-robin issue select and operand read.
// Function: a hart is a candidate when its head is valid, the hart may issue (run/debug/park
// state, from the caller) and the head has no hazard (load or multiply destination in flight,
// serializing CSR access, LSU not ready, divider busy). The hazard check takes the head's
// predecoded fields (insn_i.pd: source registers and their use, memory, CSR and divide classes),
// which the fetch buffer presents from its flops, so that the select does not wait for a decode.
// The round-robin arbiter grants one candidate; its head is popped. Each head is RVC-expanded
// and decoded in parallel with the select; the granted head's decode and its operands, read
// from the hart's register file with write-through of the W write, enter the D/X register.
// With RtmEn (redundant-thread pairs) a trailing hart's read of a CSR that it takes from the
// load value queue (lvq_hart_i) is a hazard for its dependants as a load is: the value comes in
// W, where D reads it through the write-through path; X and M hold the hart's own CSR value.
// A completion (inject_i) takes the slot instead: no hart issues in that cycle.
// Performance-monitor taps (combinational): hazard_o, a hart with a valid head that may issue is
// held by a hazard; mem_wait_o, such a head is a memory instruction and the LSU is not ready.
// Latency: combinational select; the D/X register is written by the caller at the edge.
`include "idscp_assert.svh"

module idscp_cp_issue
  import idscp_pkg::*;
  import idscp_cmp_pkg::*;
  import idscp_cp_pkg::*;
#(
    parameter int unsigned NumHarts = 4,
    // Zba, Zbb, Zbc and Zbs are decoded
    parameter bit          ZbEn     = 1'b0,
    // Performance-monitor CSRs are decoded
    parameter bit          HpmEn    = 1'b0,
    // Zicbom cache-block operations are decoded
    parameter bit          CboEn    = 1'b0,
    // Redundant-thread pairs (Cfg.rtm): lvq_hart_i is used
    parameter bit          RtmEn    = 1'b0
) (
    // Clock and reset (arbiter pointer)
    input  logic                     clk_i,
    input  logic                     rst_ni,
    // Fetch-buffer heads
    input  logic      [NumHarts-1:0] insn_valid_i,
    input  fe_insn_t  [NumHarts-1:0] insn_i,
    output logic      [NumHarts-1:0] insn_pop_o,
    // Issue permission per hart and kill of this cycle's issue per hart
    input  logic      [NumHarts-1:0] can_issue_i,
    input  logic      [NumHarts-1:0] kill_i,
    // Hazard sources
    input  dx_t                      x_i,
    input  ex_t                      m_i,
    input  ex_t                      w_i,
    input  logic                     lsu_ready_i,
    input  logic                     div_busy_i,
    input  logic                     w_hold_i,      // W holds a load for its TCM data
    // Harts whose non-deterministic CSR reads take their value from the load value queue in W
    // (the trailing harts of redundant pairs; RtmEn)
    input  logic      [NumHarts-1:0] lvq_hart_i,
    // Register files: read addresses and data per hart
    output reg_idx_t  [NumHarts-1:0] rs1_addr_o,
    output reg_idx_t  [NumHarts-1:0] rs2_addr_o,
    input  word_t     [NumHarts-1:0] rs1_data_i,
    input  word_t     [NumHarts-1:0] rs2_data_i,
    input  logic      [NumHarts-1:0] rs1_perr_i,
    input  logic      [NumHarts-1:0] rs2_perr_i,
    // Register write of this cycle (write-through)
    input  logic                     wb_we_i,
    input  hart_idx_t                wb_hidx_i,
    input  reg_idx_t                 wb_rd_i,
    input  word_t                    wb_data_i,
    // Completion injection
    input  logic                     inject_i,
    input  dx_t                      inject_dx_i,
    // D/X register next value
    output dx_t                      x_o,
    // Performance-monitor taps per hart
    output logic      [NumHarts-1:0] hazard_o,
    output logic      [NumHarts-1:0] mem_wait_o
);

  localparam int unsigned IdxW = (NumHarts > 1) ? $clog2(NumHarts) : 1;

  `IDSCP_STATIC_ASSERT(g_harts_check, (NumHarts >= 1) && (NumHarts <= idscp_cfg_pkg::MaxCmpHarts),
                       "idscp_cp_issue: NumHarts must be 1 to MaxCmpHarts")

  word_t [NumHarts-1:0] expanded;
  logic [NumHarts-1:0] rvc_illegal;
  dec_t [NumHarts-1:0] dec;
  cmp_pd_t [NumHarts-1:0] pd;
  logic [NumHarts-1:0] hazard;
  logic [NumHarts-1:0] req;
  logic [NumHarts-1:0] gnt;
  logic [IdxW-1:0] gnt_idx;
  logic issue;
  fe_insn_t head;
  dec_t head_dec;
  logic bypass_a;
  logic bypass_b;
  logic x_load;
  logic x_live;
  logic x_lvq;
  logic m_lvq;

  // ------------------------------------------------------------------ per-hart decode
  for (genvar h = 0; h < NumHarts; h++) begin : g_dec
    idscp_cp_rvc_expand u_rvc (
        .insn_i      (insn_i[h].insn),
        .compressed_i(insn_i[h].compressed),
        .insn_o      (expanded[h]),
        .illegal_o   (rvc_illegal[h])
    );

    idscp_cp_decode #(
        .ZbEn (ZbEn),
        .HpmEn(HpmEn),
        .CboEn(CboEn)
    ) u_dec (
        .insn_i       (expanded[h]),
        .rvc_illegal_i(rvc_illegal[h]),
        .dec_o        (dec[h])
    );

    assign rs1_addr_o[h] = dec[h].rs1;
    assign rs2_addr_o[h] = dec[h].rs2;
    assign pd[h] = insn_i[h].pd;

    // A valid head decodes to known fields, and every RV32C instruction that the expander
    // accepts expands to a legal base instruction (RISC-V specification, RV32C chapter).
    `IDSCP_ASSERT(HeadDecKnown, insn_valid_i[h] |-> !$isunknown({rvc_illegal[h], dec[h]}), clk_i,
                  rst_ni)
    `IDSCP_ASSERT(RvcExpandsLegal,
                  (insn_valid_i[h] && insn_i[h].compressed && !rvc_illegal[h]) |-> !dec[h].illegal,
                  clk_i, rst_ni)
    // The predecoded fields of a valid head are the decoder's: the use bits and classes, and
    // each register number that is used.
    `IDSCP_ASSERT(PdIsDecode,
                  insn_valid_i[h] |-> ((pd[h].rs1_en == dec[h].rs1_en) &&
                                       (pd[h].rs2_en == dec[h].rs2_en) &&
                                       (!pd[h].rs1_en || (pd[h].rs1 == dec[h].rs1)) &&
                                       (!pd[h].rs2_en || (pd[h].rs2 == dec[h].rs2)) &&
                                       (pd[h].is_mem == dec[h].is_mem) &&
                                       (pd[h].is_csr == dec[h].is_csr) &&
                                       (pd[h].is_div == dec[h].is_div)),
                  clk_i, rst_ni)
  end

  // ------------------------------------------------------------------ hazards (same hart only)
  // Load data reaches W, where D reads it through the write-through path: a load in X or M (or
  // held in W for its TCM data) blocks a dependent head. A multiply result is ready after M: a
  // multiply in X blocks.
  assign x_live = x_i.valid && !x_i.cpl;
  assign x_load = x_i.dec.is_mem && (x_i.dec.lsu_op != LSU_STORE) &&
                  (x_i.dec.lsu_op != LSU_FENCE) && (x_i.dec.lsu_op != LSU_FENCE_I);

  // A trailing hart's CSR instruction whose result the load value queue supplies in W: in X and
  // M its result is the hart's own CSR value, so its dependants wait as a load's (no logic
  // without RtmEn).
  if (RtmEn) begin : g_lvq_csr
    import idscp_rcv_pkg::rtm_csr_nondet;
    logic x_nd;
    logic m_nd;
    logic w_nd;
    logic w_lvq;
    assign x_nd  = rtm_csr_nondet(x_i.dec.csr_addr);
    assign m_nd  = rtm_csr_nondet(m_i.csr_addr);
    assign w_nd  = rtm_csr_nondet(w_i.csr_addr);
    assign x_lvq = x_live && x_i.dec.is_csr && x_nd && lvq_hart_i[x_i.hidx[IdxW-1:0]];
    assign m_lvq = m_i.valid && !m_i.cpl && m_i.is_csr && m_nd && lvq_hart_i[m_i.hidx[IdxW-1:0]];
    assign w_lvq = w_i.valid && !w_i.cpl && w_i.is_csr && w_nd && lvq_hart_i[w_i.hidx[IdxW-1:0]];

    // No instruction of such a hart in X takes an operand forwarded from an older instruction
    // of its hart in M or W whose result the queue supplies (the X stage forwards M and W
    // results of the same hart).
    logic x_fwd_lvq;
    always_comb begin
      x_fwd_lvq = 1'b0;
      if (x_live && lvq_hart_i[x_i.hidx[IdxW-1:0]]) begin
        if (m_lvq && (m_i.hidx == x_i.hidx) && m_i.rd_we &&
            ((x_i.dec.rs1_en && (x_i.dec.rs1 == m_i.rd)) ||
             (x_i.dec.rs2_en && (x_i.dec.rs2 == m_i.rd)))) begin
          x_fwd_lvq = 1'b1;
        end
        if (w_lvq && (w_i.hidx == x_i.hidx) && w_i.rd_we &&
            ((x_i.dec.rs1_en && (x_i.dec.rs1 == w_i.rd)) ||
             (x_i.dec.rs2_en && (x_i.dec.rs2 == w_i.rd)))) begin
          x_fwd_lvq = 1'b1;
        end
      end
    end
    `IDSCP_ASSERT(LvqResultNotForwarded, !x_fwd_lvq, clk_i, rst_ni)
  end else begin : g_no_lvq_csr
    assign x_lvq = 1'b0;
    assign m_lvq = 1'b0;
    logic unused_lvq;
    assign unused_lvq = ^lvq_hart_i;
  end

  always_comb begin
    hazard = '0;
    for (int unsigned h = 0; h < NumHarts; h++) begin
      logic x_same;
      logic m_same;
      logic w_same;
      logic x_rd_hit;
      logic m_rd_hit;
      logic w_rd_hit;
      x_same = x_live && (x_i.hidx == hart_idx_t'(h));
      m_same = m_i.valid && (m_i.hidx == hart_idx_t'(h));
      w_same = w_i.valid && (w_i.hidx == hart_idx_t'(h));
      x_rd_hit = x_i.dec.rd_we && ((pd[h].rs1_en && (pd[h].rs1 == x_i.dec.rd)) ||
                                   (pd[h].rs2_en && (pd[h].rs2 == x_i.dec.rd)));
      m_rd_hit = m_i.rd_we && ((pd[h].rs1_en && (pd[h].rs1 == m_i.rd)) ||
                               (pd[h].rs2_en && (pd[h].rs2 == m_i.rd)));
      w_rd_hit = w_i.rd_we && ((pd[h].rs1_en && (pd[h].rs1 == w_i.rd)) ||
                               (pd[h].rs2_en && (pd[h].rs2 == w_i.rd)));
      if (x_same && x_rd_hit && (x_load || x_i.dec.is_mul || x_lvq)) begin
        hazard[h] = 1'b1;
      end
      if (m_same && m_rd_hit && (m_i.is_load || m_lvq)) begin
        hazard[h] = 1'b1;
      end
      // A load held in W writes its register in the next cycle (write-through from then on).
      if (w_same && w_rd_hit && w_hold_i) begin
        hazard[h] = 1'b1;
      end
      // CSR instructions read the CSRs in X: every older instruction must have left W.
      if (pd[h].is_csr && ((x_i.valid && (x_i.hidx == hart_idx_t'(h))) || m_same || w_same)) begin
        hazard[h] = 1'b1;
      end
      if (pd[h].is_mem && !lsu_ready_i) begin
        hazard[h] = 1'b1;
      end
      if (pd[h].is_div && (div_busy_i || (x_live && x_i.dec.is_div))) begin
        hazard[h] = 1'b1;
      end
    end
  end

  // ------------------------------------------------------------------ select
  assign req = insn_valid_i & can_issue_i & ~hazard & {NumHarts{!inject_i}};

  idscp_rr_arb #(
      .N(NumHarts)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req),
      .advance_i(issue),
      .gnt_o    (gnt),
      .gnt_idx_o(gnt_idx)
  );

  assign issue = (req != '0);

  always_comb begin
    for (int unsigned h = 0; h < NumHarts; h++) begin
      hazard_o[h] = insn_valid_i[h] && can_issue_i[h] && !inject_i && hazard[h];
      mem_wait_o[h] = insn_valid_i[h] && can_issue_i[h] && !inject_i && pd[h].is_mem &&
                      !lsu_ready_i;
    end
  end
  assign insn_pop_o = gnt;
  assign head = insn_i[gnt_idx];
  assign head_dec = dec[gnt_idx];
  // The granted head's predecoded fields are its decode's (PdIsDecode); D/X takes the decode.
  logic unused_head_pd;
  assign unused_head_pd = ^head.pd;
  assign bypass_a = wb_we_i && (wb_hidx_i == hart_idx_t'(gnt_idx)) && (wb_rd_i == head_dec.rs1);
  assign bypass_b = wb_we_i && (wb_hidx_i == hart_idx_t'(gnt_idx)) && (wb_rd_i == head_dec.rs2);

  // ------------------------------------------------------------------ D/X register value
  always_comb begin
    if (inject_i) begin
      x_o = inject_dx_i;
    end else begin
      x_o = '0;
      x_o.valid = issue && !kill_i[gnt_idx];
      x_o.hidx = hart_idx_t'(gnt_idx);
      x_o.pc = head.pc;
      x_o.insn = head.insn;
      x_o.compressed = head.compressed;
      x_o.pred_taken = head.pred_taken;
      x_o.pred_target = head.pred_target;
      x_o.ghr = head.ghr;
      x_o.ras_ptr = head.ras_ptr;
      x_o.fetch_error = head.fetch_error;
      x_o.fault_hi = head.fault_hi;
      x_o.dec = head_dec;
      x_o.rs1_val = bypass_a ? wb_data_i : rs1_data_i[gnt_idx];
      x_o.rs2_val = bypass_b ? wb_data_i : rs2_data_i[gnt_idx];
      // A head with a fetch error has no meaningful operands: it traps without a parity check.
      if (head.fetch_error) begin
        x_o.par_err = 1'b0;
      end else if (head_dec.rs1_en && !bypass_a && rs1_perr_i[gnt_idx]) begin
        x_o.par_err = 1'b1;
        x_o.par_reg = head_dec.rs1;
      end else if (head_dec.rs2_en && !bypass_b && rs2_perr_i[gnt_idx]) begin
        x_o.par_err = 1'b1;
        x_o.par_reg = head_dec.rs2;
      end
    end
  end

  `IDSCP_ASSERT_ONEHOT0(PopOneHot0, insn_pop_o, clk_i, rst_ni)
  `IDSCP_ASSERT(PopOnlyValid, (insn_pop_o & ~insn_valid_i) == '0, clk_i, rst_ni)
  `IDSCP_ASSERT(NoPopOnInject, inject_i |-> (insn_pop_o == '0), clk_i, rst_ni)

endmodule
