// idscp_intc_timer: machine timer, per-hart compare and software-interrupt registers.
// Function: mtime counts clk_i cycles (64 bits); MTIMECMP[h] and MSIP[h] per hart h = 0..N.
// mtip_o[h] = (mtime >= MTIMECMP[h]), compared in two registered stages (32-bit halves).
// Registers decoded on addr[11:2] of the TIMER block; strobes byte by byte. A compute hart
// writes only its own MTIMECMP and MSIP (other slots: error) and cannot write mtime.
// Every register is an idscp_tmr_reg; err_o is high in a cycle in which the copies of one of them
// differ.
// Latency: request always accepted, response one cycle later. mtip_o in cycle c + 2 is the
// compare of the values of cycle c; msip_o follows MSIP from the cycle after the write.
// Handshakes: valid/ready request (always ready), valid-only response.
`include "idscp_assert.svh"

module idscp_intc_timer #(
    parameter int unsigned NumHarts = 5
) (
    // Clock and reset
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // Register bus (TIMER block)
    input  logic                              tmr_req_valid_i,
    output logic                              tmr_req_ready_o,
    input  idscp_pkg::rb_req_t                tmr_req_i,
    output logic                              tmr_rsp_valid_o,
    output idscp_pkg::rb_rsp_t                tmr_rsp_o,
    // Interrupt lines (index hart id) and time base
    output logic               [NumHarts-1:0] mtip_o,
    output logic               [NumHarts-1:0] msip_o,
    output logic               [        63:0] mtime_o,
    // Voter disagreement of a register of this module in this cycle
    output logic                              err_o
);

  import idscp_pkg::*;
  import idscp_regmap_pkg::*;
  import idscp_intc_pkg::*;

  `IDSCP_STATIC_ASSERT(g_harts_check, (NumHarts >= 1) && (NumHarts <= MaxTgts),
                       "idscp_intc_timer: NumHarts out of range")

  typedef logic [TimerHalfW-1:0] half_t;

  localparam half_t HalfOnes = '1;
  localparam int unsigned CmpSlotW = CmpSlotBits - 3;  // 8 bytes per compare slot
  localparam int unsigned MsipSlotW = MsipSlotBits - 2;  // 4 bytes per MSIP slot

  function automatic word_t apply_strb(word_t old_value, word_t new_value, logic [3:0] strb);
    word_t result;
    for (int b = 0; b < 4; b++) begin
      result[8*b+:8] = strb[b] ? new_value[8*b+:8] : old_value[8*b+:8];
    end
    return result;
  endfunction

  // Voter flags of the registers outside the per-hart blocks.
  typedef enum int unsigned {
    ErrMtimeLo,
    ErrMtimeHi,
    ErrCarry,
    ErrRspValid,
    ErrRsp,
    NumErr
  } err_idx_e;

  logic [NumErr-1:0] err;
  logic [NumHarts-1:0] err_hart;

  // ------------------------------- decode --------------------------------------------------
  logic [RegBlockBits-1:0] reg_offset;
  logic wr_en;
  logic rd_en;
  logic is_cmp;
  logic mtime_lo_sel;
  logic mtime_hi_sel;
  logic cmp_area;
  logic msip_area;
  logic [CmpSlotW-1:0] cmp_slot;
  logic cmp_hi_half;
  logic [MsipSlotW-1:0] msip_slot;
  logic slot_exists;
  logic slot_denied;
  logic offset_valid;
  logic write_allowed;

  assign tmr_req_ready_o = 1'b1;
  assign reg_offset = {tmr_req_i.addr[RegBlockBits-1:2], 2'b00};
  assign wr_en = tmr_req_valid_i && tmr_req_i.write;
  assign rd_en = tmr_req_valid_i && !tmr_req_i.write;
  assign is_cmp = (tmr_req_i.master == RB_MST_CMP);

  assign mtime_lo_sel = (reg_offset == TIMER_MTIME_LO);
  assign mtime_hi_sel = (reg_offset == TIMER_MTIME_HI);
  assign cmp_area = (reg_offset[RegBlockBits-1:CmpSlotBits]
                     == TIMER_MTIMECMP[RegBlockBits-1:CmpSlotBits]);
  assign cmp_slot = reg_offset[CmpSlotBits-1:3];
  assign cmp_hi_half = reg_offset[2];
  assign msip_area = (reg_offset[RegBlockBits-1:MsipSlotBits]
                      == TIMER_MSIP[RegBlockBits-1:MsipSlotBits]);
  assign msip_slot = reg_offset[MsipSlotBits-1:2];

  always_comb begin : p_slot
    slot_exists = 1'b0;
    slot_denied = 1'b0;
    if (cmp_area) begin
      slot_exists = int'(cmp_slot) < int'(NumHarts);
      slot_denied = is_cmp && (tmr_req_i.hart != hart_id_t'(cmp_slot));
    end else if (msip_area) begin
      slot_exists = int'(msip_slot) < int'(NumHarts);
      slot_denied = is_cmp && (tmr_req_i.hart != hart_id_t'(msip_slot));
    end
  end

  // A compute write to another hart's slot is an error; its reads are allowed.
  assign offset_valid = mtime_lo_sel || mtime_hi_sel
                        || (slot_exists && !(tmr_req_i.write && slot_denied));
  assign write_allowed = wr_en && offset_valid;

  logic unused_req_fields;
  assign unused_req_fields = ^{tmr_req_i.addr[AddrW-1:RegBlockBits], tmr_req_i.addr[1:0]};

  // ------------------------------- mtime ---------------------------------------------------
  // The carry into the high half is registered one cycle ahead (low half all ones), so each
  // half is a 32-bit increment.
  half_t mtime_lo_d;
  half_t mtime_lo_q;
  half_t mtime_hi_d;
  half_t mtime_hi_q;
  logic  carry_d;
  logic  carry_q;

  always_comb begin : p_mtime
    mtime_lo_d = mtime_lo_q + 1'b1;
    mtime_hi_d = mtime_hi_q + half_t'(carry_q);
    if (write_allowed && !is_cmp && mtime_lo_sel) begin
      mtime_lo_d = apply_strb(mtime_lo_q, tmr_req_i.wdata, tmr_req_i.strb);
    end
    if (write_allowed && !is_cmp && mtime_hi_sel) begin
      mtime_hi_d = apply_strb(mtime_hi_q, tmr_req_i.wdata, tmr_req_i.strb);
    end
    carry_d = (mtime_lo_d == HalfOnes);
  end

  idscp_tmr_reg #(
      .Width(TimerHalfW)
  ) u_mtime_lo_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (mtime_lo_d),
      .q_o   (mtime_lo_q),
      .err_o (err[ErrMtimeLo])
  );

  idscp_tmr_reg #(
      .Width(TimerHalfW)
  ) u_mtime_hi_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (mtime_hi_d),
      .q_o   (mtime_hi_q),
      .err_o (err[ErrMtimeHi])
  );

  idscp_tmr_reg #(
      .Width(1)
  ) u_carry_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (carry_d),
      .q_o   (carry_q),
      .err_o (err[ErrCarry])
  );

  assign mtime_o = {mtime_hi_q, mtime_lo_q};

  // ------------------------------- per-hart compare and MSIP -------------------------------
  half_t [NumHarts-1:0] cmp_lo_q;
  half_t [NumHarts-1:0] cmp_hi_q;
  logic  [NumHarts-1:0] msip_q;
  logic  [NumHarts-1:0] hi_gt_q;
  logic  [NumHarts-1:0] hi_eq_q;
  logic  [NumHarts-1:0] lo_ge_q;
  logic  [NumHarts-1:0] mtip_q;

  for (genvar h = 0; h < NumHarts; h++) begin : gen_hart
    logic cmp_lo_wr;
    logic cmp_hi_wr;
    logic msip_wr;
    half_t cmp_lo_d;
    half_t cmp_hi_d;
    logic [4:0] hart_err;

    assign cmp_lo_wr = write_allowed && cmp_area && (cmp_slot == CmpSlotW'(h)) && !cmp_hi_half;
    assign cmp_hi_wr = write_allowed && cmp_area && (cmp_slot == CmpSlotW'(h)) && cmp_hi_half;
    assign msip_wr = write_allowed && msip_area && (msip_slot == MsipSlotW'(h))
                     && tmr_req_i.strb[0];

    // The write data of a compare half: the written bytes replace the old ones.
    assign cmp_lo_d = apply_strb(cmp_lo_q[h], tmr_req_i.wdata, tmr_req_i.strb);
    assign cmp_hi_d = apply_strb(cmp_hi_q[h], tmr_req_i.wdata, tmr_req_i.strb);

    idscp_tmr_reg #(
        .Width     (TimerHalfW),
        .ResetValue(HalfOnes)
    ) u_cmp_lo_q (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (cmp_lo_wr),
        .d_i   (cmp_lo_d),
        .q_o   (cmp_lo_q[h]),
        .err_o (hart_err[0])
    );

    idscp_tmr_reg #(
        .Width     (TimerHalfW),
        .ResetValue(HalfOnes)
    ) u_cmp_hi_q (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (cmp_hi_wr),
        .d_i   (cmp_hi_d),
        .q_o   (cmp_hi_q[h]),
        .err_o (hart_err[1])
    );

    idscp_tmr_reg #(
        .Width(1)
    ) u_msip_q (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (msip_wr),
        .d_i   (tmr_req_i.wdata[0]),
        .q_o   (msip_q[h]),
        .err_o (hart_err[2])
    );

    // Stage 1: 32-bit compares of the halves (high greater, high equal, low greater or equal);
    // stage 2: combine into mtip.
    idscp_tmr_reg #(
        .Width(3)
    ) u_cmp_s1_q (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (1'b1),
        .d_i   ({mtime_hi_q > cmp_hi_q[h], mtime_hi_q == cmp_hi_q[h], mtime_lo_q >= cmp_lo_q[h]}),
        .q_o   ({hi_gt_q[h], hi_eq_q[h], lo_ge_q[h]}),
        .err_o (hart_err[3])
    );

    idscp_tmr_reg #(
        .Width(1)
    ) u_mtip_q (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (1'b1),
        .d_i   (hi_gt_q[h] || (hi_eq_q[h] && lo_ge_q[h])),
        .q_o   (mtip_q[h]),
        .err_o (hart_err[4])
    );

    assign err_hart[h] = |hart_err;
  end

  assign mtip_o = mtip_q;
  assign msip_o = msip_q;

  // ------------------------------- read data and response ----------------------------------
  logic rsp_valid_q;
  rb_rsp_t rsp_d;
  rb_rsp_t rsp_q;

  always_comb begin : p_read
    rsp_d = '0;
    if (rd_en && offset_valid) begin
      if (mtime_lo_sel) begin
        rsp_d.rdata = mtime_lo_q;
      end else if (mtime_hi_sel) begin
        rsp_d.rdata = mtime_hi_q;
      end else if (cmp_area) begin
        rsp_d.rdata = cmp_hi_half ? cmp_hi_q[cmp_slot] : cmp_lo_q[cmp_slot];
      end else begin
        rsp_d.rdata[0] = msip_q[msip_slot];
      end
    end
    rsp_d.error = tmr_req_valid_i && !offset_valid;
  end

  idscp_tmr_reg #(
      .Width(1)
  ) u_rsp_valid_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (tmr_req_valid_i),
      .q_o   (rsp_valid_q),
      .err_o (err[ErrRspValid])
  );

  idscp_tmr_reg #(
      .Width($bits(rb_rsp_t))
  ) u_rsp_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (rsp_d),
      .q_o   (rsp_q),
      .err_o (err[ErrRsp])
  );

  assign err_o = (|err) || (|err_hart);

  assign tmr_rsp_valid_o = rsp_valid_q;
  assign tmr_rsp_o = rsp_q;

  // ------------------------------- assertions ----------------------------------------------
  `IDSCP_ASSERT_HANDSHAKE(a_req_handshake, tmr_req_valid_i, tmr_req_ready_o, tmr_req_i, clk_i,
                          rst_ni)
  `IDSCP_ASSERT(a_rsp_one_cycle, tmr_req_valid_i |=> tmr_rsp_valid_o, clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(a_rsp_valid_known, tmr_rsp_valid_o, clk_i, rst_ni)
  // The registered carry matches the low half.
  `IDSCP_ASSERT(a_carry, carry_q == (mtime_lo_q == HalfOnes), clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(a_mtip_known, mtip_o, clk_i, rst_ni)

endmodule
