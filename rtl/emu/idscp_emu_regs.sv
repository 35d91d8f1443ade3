// idscp_emu_regs: register block of the error management unit (EMU block, shared segment).
// Decodes addr[11:2] (bank b at 0x40 * b, SUMMARY at 0x800, EMU_STALE_CLEARS at 0x804), turns
// control-core writes into per-bank write commands, counts the banks' stale clears (saturating)
// and registers the read data. Writes by other masters and writes of read-only registers are
// ignored without error; offsets that are not registers answer an error. Reads have no side
// effect for any master.
// Handshake: request always accepted (ready = 1); response exactly one cycle after each accepted
// request, from flops. A read accepted in cycle r returns the bank state of cycle r; a write
// accepted in cycle w takes effect at the end of cycle w. Every register is an idscp_tmr_reg;
// err_o reports a copy disagreement of any of them in the same cycle.
`include "idscp_assert.svh"

module idscp_emu_regs #(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain
) (
    // Clock and reset
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    // Register bus: EMU block
    input  logic                                              rb_req_valid_i,
    output logic                                              rb_req_ready_o,
    input  idscp_pkg::rb_req_t                                rb_req_i,
    output logic                                              rb_rsp_valid_o,
    output idscp_pkg::rb_rsp_t                                rb_rsp_o,
    // Bank state and write commands
    input  idscp_emu_pkg::emu_bank_view_t [Cfg.emu_banks-1:0] view_i,
    output idscp_emu_pkg::emu_bank_wr_t   [Cfg.emu_banks-1:0] wr_o,
    output idscp_pkg::word_t                                  wdata_o,
    output logic                          [              3:0] strb_o,
    // Stale B_STATUS clears of the banks (in the write's cycle)
    input  logic                          [Cfg.emu_banks-1:0] stale_i,
    // A copy of a register of this block disagrees in this cycle (combinational)
    output logic                                              err_o
);

  import idscp_pkg::*;
  import idscp_regmap_pkg::*;
  import idscp_emu_pkg::*;

  localparam int unsigned NumBanks = Cfg.emu_banks;
  localparam int unsigned BankBits = 8;  // SUMMARY fields are sized for eight banks

  `IDSCP_STATIC_ASSERT(gen_cfg_check, idscp_cfg_pkg::cfg_check(Cfg), "illegal configuration")
  `IDSCP_STATIC_ASSERT(gen_bank_bits, NumBanks <= BankBits, "SUMMARY holds eight banks")

  // ------------------------------- decode --------------------------------------------------
  logic [11:0] reg_offset;
  logic [11:0] bank_reg_off;  // offset inside the bank
  logic [BankIdxW-1:0] bank_idx;
  logic bank_range;
  logic bank_reg_valid;
  logic bank_hit;
  logic summary_hit;
  logic stale_hit;
  logic offset_valid;
  logic cc_write;
  logic rd_en;

  assign rb_req_ready_o = 1'b1;
  // Word offset: addr[1:0] of a byte or halfword access only positions the strobes.
  assign reg_offset = {rb_req_i.addr[RegBlockBits-1:2], 2'b00};
  assign bank_reg_off = {6'h00, reg_offset[BankIdxLsb-1:0]};
  assign bank_idx = reg_offset[BankIdxLsb+:BankIdxW];
  assign bank_range = (reg_offset < EMU_SUMMARY) && (int'(bank_idx) < int'(NumBanks));

  always_comb begin : p_bank_reg_valid
    unique case (bank_reg_off)
      EMU_B_STATUS, EMU_B_ADDR, EMU_B_SYNDROME, EMU_B_CE_COUNT, EMU_B_CE_THRESH, EMU_B_CTRL: begin
        bank_reg_valid = 1'b1;
      end
      default: bank_reg_valid = 1'b0;
    endcase
  end

  assign bank_hit = bank_range && bank_reg_valid;
  assign summary_hit = (reg_offset == EMU_SUMMARY);
  assign stale_hit = (reg_offset == EMU_STALE_CLEARS);
  assign offset_valid = bank_hit || summary_hit || stale_hit;
  assign cc_write = rb_req_valid_i && rb_req_i.write && (rb_req_i.master == RB_MST_CC);
  assign rd_en = rb_req_valid_i && !rb_req_i.write;

  // Hart and the block-base address bits are not used (the fabric decodes the base).
  logic unused_req_fields;
  assign unused_req_fields = ^{rb_req_i.hart, rb_req_i.addr[AddrW-1:RegBlockBits],
                               rb_req_i.addr[1:0]};

  // ------------------------------- write commands ------------------------------------------
  for (genvar b = 0; b < NumBanks; b++) begin : gen_wr
    logic sel;
    assign sel = cc_write && bank_hit && (int'(bank_idx) == b);
    assign wr_o[b].status = sel && (bank_reg_off == EMU_B_STATUS);
    assign wr_o[b].count = sel && (bank_reg_off == EMU_B_CE_COUNT);
    assign wr_o[b].thresh = sel && (bank_reg_off == EMU_B_CE_THRESH);
    assign wr_o[b].ctrl = sel && (bank_reg_off == EMU_B_CTRL);
  end

  assign wdata_o = rb_req_i.wdata;
  assign strb_o  = rb_req_i.strb;

  // ------------------------------- stale-clear counter -------------------------------------
  // One write per cycle reaches one bank, so at most one stale clear per cycle.
  stale_count_t stale_cnt_d;
  stale_count_t stale_cnt_q;
  logic stale_any;

  assign stale_any = |stale_i;

  always_comb begin : p_stale_cnt
    stale_cnt_d = stale_cnt_q;
    if (stale_any && (stale_cnt_q != StaleCountMax)) begin
      stale_cnt_d = stale_cnt_q + stale_count_t'(1);
    end
  end

  logic err_stale_cnt;

  idscp_tmr_reg #(
      .Width(StaleCountW)
  ) u_stale_cnt_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (stale_cnt_d),
      .q_o   (stale_cnt_q),
      .err_o (err_stale_cnt)
  );

  // ------------------------------- read data -----------------------------------------------
  emu_bank_view_t view_sel;
  word_t bank_rdata;
  word_t summary_rdata;
  word_t rdata_d;

  // The threshold flag is read through SUMMARY only.
  logic unused_view_sel;
  assign unused_view_sel = view_sel.th_reached;

  always_comb begin : p_view_sel
    view_sel = '0;
    for (int b = 0; b < NumBanks; b++) begin
      if (int'(bank_idx) == b) begin
        view_sel = view_i[b];
      end
    end
  end

  always_comb begin : p_bank_rdata
    bank_rdata = '0;
    unique case (bank_reg_off)
      EMU_B_STATUS: begin
        bank_rdata[StatusValid] = view_sel.rec.valid;
        bank_rdata[StatusSevLo+:$bits(err_sev_e)] = view_sel.rec.sev;
        bank_rdata[StatusSrcLo+:$bits(err_src_e)] = view_sel.rec.src;
        bank_rdata[StatusHartLo+:HartIdW] = view_sel.rec.hart;
        bank_rdata[StatusOverflow] = view_sel.rec.overflow;
        bank_rdata[StatusSeqLo+:SeqW] = view_sel.seq;
      end
      EMU_B_ADDR:      bank_rdata = view_sel.rec.addr;
      EMU_B_SYNDROME:  bank_rdata[SyndromeW-1:0] = view_sel.rec.syndrome;
      EMU_B_CE_COUNT:  bank_rdata[CeCountW-1:0] = view_sel.count;
      EMU_B_CE_THRESH: bank_rdata[CeCountW-1:0] = view_sel.thresh;
      EMU_B_CTRL:      bank_rdata[CtrlW-1:0] = view_sel.ctrl;
      default:         bank_rdata = '0;
    endcase
  end

  always_comb begin : p_summary_rdata
    summary_rdata = '0;
    for (int b = 0; b < NumBanks; b++) begin
      summary_rdata[SummaryValidLo+b] = view_i[b].rec.valid;
      summary_rdata[SummaryThLo+b] = view_i[b].th_reached;
    end
  end

  always_comb begin : p_rdata
    rdata_d = '0;
    if (rd_en && bank_hit) begin
      rdata_d = bank_rdata;
    end else if (rd_en && summary_hit) begin
      rdata_d = summary_rdata;
    end else if (rd_en && stale_hit) begin
      rdata_d[StaleCountW-1:0] = stale_cnt_q;
    end
  end

  // ------------------------------- response ------------------------------------------------
  // Loaded every cycle: without a request the response reads valid 0, rdata 0, error 0.
  logic rsp_valid_q;
  rb_rsp_t rsp_d;
  rb_rsp_t rsp_q;
  logic err_rsp_valid;
  logic err_rsp;

  assign rsp_d.rdata = rdata_d;
  assign rsp_d.error = rb_req_valid_i && !offset_valid;

  idscp_tmr_reg #(
      .Width(1)
  ) u_rsp_valid_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (rb_req_valid_i),
      .q_o   (rsp_valid_q),
      .err_o (err_rsp_valid)
  );

  idscp_tmr_reg #(
      .Width($bits(rb_rsp_t))
  ) u_rsp_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (rsp_d),
      .q_o   (rsp_q),
      .err_o (err_rsp)
  );

  assign rb_rsp_valid_o = rsp_valid_q;
  assign rb_rsp_o = rsp_q;

  assign err_o = err_stale_cnt || err_rsp_valid || err_rsp;

  // ------------------------------- assertions ----------------------------------------------
  `IDSCP_ASSERT_HANDSHAKE(a_req_handshake, rb_req_valid_i, rb_req_ready_o, rb_req_i, clk_i, rst_ni)
  `IDSCP_ASSERT(a_one_rsp_per_req, rb_req_valid_i |=> rb_rsp_valid_o, clk_i, rst_ni)
  `IDSCP_ASSERT(a_rsp_only_after_req, rb_rsp_valid_o |-> $past(rb_req_valid_i), clk_i, rst_ni)
  `IDSCP_ASSERT_ONEHOT0(a_wr_onehot, wr_o, clk_i, rst_ni)
  `IDSCP_ASSERT_IMPLY(a_wr_only_cc, |wr_o, cc_write, clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(a_rsp_valid_known, rb_rsp_valid_o, clk_i, rst_ni)
  `IDSCP_ASSERT_ONEHOT0(a_stale_onehot, stale_i, clk_i, rst_ni)
  `IDSCP_ASSERT_IMPLY(a_stale_from_write, stale_any, |wr_o, clk_i, rst_ni)
  `IDSCP_ASSERT(a_stale_counted,
                (stale_any && (stale_cnt_q != StaleCountMax)) |=> (stale_cnt_q == $past
                (stale_cnt_q) + stale_count_t'(1)), clk_i, rst_ni)
  `IDSCP_ASSERT(a_stale_cnt_hold, !stale_any |=> (stale_cnt_q == $past(stale_cnt_q)), clk_i, rst_ni)

endmodule
