// idscp_ctq_ctrl: register block, transfer state and pointers of the context transfer queue.
// Function: decodes the CTQ register block (CONFIG, PUSH, CMD, STATUS on addr[11:2]), holds the
// transfer state, CONFIG, the write pointer, level, words still to be pushed and the overflow
// bit, and per compute
// hart its read pointer, available count and hand-over flag. Selects the one pop of the cycle: a
// hit-path commit first, else the fast-page pop the responder reports in fp_take_i. Entries free
// in order: the oldest entry frees when no other destination still has to read it.
// A push that finds the queue full is refused (error response) and sets the sticky overflow bit.
// Handshakes: rb_req valid/ready with ready constant 1 (no request ever waits on the queue),
// rb_rsp a one-cycle pulse. Latency: register response in the cycle after acceptance; every
// state change of a request or pop in cycle t is visible in t + 1.
`include "idscp_assert.svh"

module idscp_ctq_ctrl #(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain,
    localparam int unsigned N = Cfg.num_cmp_harts,
    localparam int unsigned IdxW = $clog2(Cfg.ctq_entries),
    localparam int unsigned CntW = IdxW + 1
) (
    // Clock and reset
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    // Register bus: CTQ block
    input  logic                                     rb_req_valid_i,
    output logic                                     rb_req_ready_o,
    input  idscp_pkg::rb_req_t                       rb_req_i,
    output logic                                     rb_rsp_valid_o,
    output idscp_pkg::rb_rsp_t                       rb_rsp_o,
    // Hit-path pop commit
    input  logic                                     pop_valid_i,
    input  idscp_pkg::hart_id_t                      pop_hart_i,
    // Fast-page responder: its pop taking a word (one-hot hart), POP answers per hart
    input  logic                                     fp_take_i,
    input  logic                [   N-1:0]           fp_sel_i,
    input  logic                [   N-1:0]           fp_answer_i,
    // Per-hart view for the responder and the hit path (index hart id - 1)
    output logic                [   N-1:0]           dest_o,
    output logic                [   N-1:0][CntW-1:0] avail_cnt_o,
    output logic                [   N-1:0]           exhausted_o,
    output logic                [   N-1:0][     1:0] peek_avail_o,
    output logic                                     abort_o,
    // The state is ABORTED (an abort of an earlier cycle)
    output logic                                     aborted_o,
    output logic                                     hit_take_o,
    // Entry storage: write port and read pointers
    output logic                                     wr_en_o,
    output logic                [IdxW-1:0]           wr_idx_o,
    output idscp_pkg::word_t                         wr_data_o,
    output logic                [   N-1:0][IdxW-1:0] rd_idx_o,
    // Interrupts
    output logic                [   N-1:0]           handover_irq_o,
    output logic                                     done_irq_o,
    // Voter disagreement of any register of this module in this cycle
    output logic                                     err_o
);

  import idscp_pkg::*;
  import idscp_regmap_pkg::*;
  import idscp_ctq_pkg::*;

  localparam int unsigned E = Cfg.ctq_entries;
  localparam int unsigned RspW = $bits(rb_rsp_t);

  `IDSCP_STATIC_ASSERT(gen_cfg_check, idscp_cfg_pkg::cfg_check(Cfg), "illegal configuration")
  `IDSCP_STATIC_ASSERT(gen_level_width, CntW <= LevelW, "ctq: level does not fit its field")

  // Voter flags, one per register instance.
  typedef enum int unsigned {
    ErrState    = 0,
    ErrMask     = 1,
    ErrCount    = 2,
    ErrBcast    = 3,
    ErrPushLeft = 4,
    ErrStarted  = 5,
    ErrWrIdx    = 6,
    ErrLevel    = 7,
    ErrRspValid = 8,
    ErrRsp      = 9,
    ErrHandover = 10,
    ErrOverflow = 11,
    NumErrFixed = 12
  } err_idx_e;

  logic [NumErrFixed-1:0] err_fixed;
  logic [N-1:0] err_rd_idx;
  logic [N-1:0] err_avail;

  // ------------------------------- registers (voted values) --------------------------------
  ctq_state_e state_q;
  logic [1:0] state_raw_q;
  logic [1:0] state_raw_d;
  ctq_state_e state_d;
  logic [N-1:0] mask_q;  // bit h - 1: hart id h is a destination
  logic [CountW-1:0] count_q;
  logic bcast_q;
  logic [CountW-1:0] push_left_d;
  logic [CountW-1:0] push_left_q;
  logic started_d;
  logic started_q;
  logic overflow_d;
  logic overflow_q;
  logic [IdxW-1:0] wr_idx_d;
  logic [IdxW-1:0] wr_idx_q;
  logic [CntW-1:0] level_d;
  logic [CntW-1:0] level_q;
  logic [N-1:0][IdxW-1:0] rd_idx_d;
  logic [N-1:0][IdxW-1:0] rd_idx_q;
  logic [N-1:0][CntW-1:0] avail_d;
  logic [N-1:0][CntW-1:0] avail_q;
  logic [N-1:0] handover_d;
  logic [N-1:0] handover_q;
  logic rsp_valid_q;
  rb_rsp_t rsp_d;
  rb_rsp_t rsp_q;

  // ------------------------------- register access decode ----------------------------------
  logic [11:0] reg_offset;
  logic is_config;
  logic is_push;
  logic is_cmd;
  logic is_status;
  logic wr_req;
  logic accept;
  logic push_open;  // ACTIVE with words still to be pushed
  logic full;
  logic push_take;
  logic push_refused;  // push with words still to be pushed that finds the queue full
  ctq_config_t config_cur;
  ctq_config_t config_new;
  logic config_legal;
  logic config_take;
  logic abort_take;
  logic ack_take;
  logic clr_overflow_take;

  // Word offset: addr[1:0] of a byte or halfword access only positions the strobes.
  assign reg_offset = {rb_req_i.addr[RegBlockBits-1:2], 2'b00};
  assign is_config = (reg_offset == CTQ_CONFIG);
  assign is_push = (reg_offset == CTQ_PUSH);
  assign is_cmd = (reg_offset == CTQ_CMD);
  assign is_status = (reg_offset == CTQ_STATUS);
  assign wr_req = rb_req_i.write;

  // Requester identity is not used: the fabric admits only permitted masters to this block.
  logic unused_req_fields;
  assign unused_req_fields = ^{
    rb_req_i.master, rb_req_i.hart, rb_req_i.addr[AddrW-1:RegBlockBits], rb_req_i.addr[1:0]
  };

  assign push_open = (state_q == CTQ_ACTIVE) && (push_left_q != '0);
  assign full = (level_q == CntW'(E));

  // Every request is accepted in the cycle it is valid: the control core's private port never
  // waits on the compute harts. A push to a full queue is answered with an error instead. Full is
  // the level of this cycle; room freed by a pop of this cycle counts from the next cycle.
  assign rb_req_ready_o = 1'b1;
  assign accept = rb_req_valid_i;
  assign push_take = accept && wr_req && is_push && push_open && !full;
  assign push_refused = accept && wr_req && is_push && push_open && full;

  // Byte strobes applied to a register's old value.
  function automatic word_t apply_strb(word_t old_value, word_t new_value, logic [3:0] strb);
    word_t result;
    for (int b = 0; b < 4; b++) begin
      result[8*b+:8] = strb[b] ? new_value[8*b+:8] : old_value[8*b+:8];
    end
    return result;
  endfunction

  always_comb begin : p_config_cur
    config_cur = '0;
    config_cur.bcast = bcast_q;
    config_cur.count = count_q;
    config_cur.mask = MaskW'({mask_q, 1'b0});
  end

  assign config_new = ctq_config_t'(apply_strb(config_cur, rb_req_i.wdata, rb_req_i.strb));

  // CONFIG bits [30:24] are reserved: not stored, read as 0.
  logic unused_config_rsvd;
  assign unused_config_rsvd = ^config_new.rsvd;

  // A mask must name at least one compute hart and only existing ones (bit 0 is the control core).
  always_comb begin : p_config_legal
    config_legal = (config_new.mask != '0) && !config_new.mask[0];
    for (int unsigned b = N + 1; b < MaskW; b++) begin
      config_legal &= !config_new.mask[b];
    end
  end

  assign config_take = accept && wr_req && is_config && (state_q != CTQ_ACTIVE) && config_legal;
  assign abort_take = accept && wr_req && is_cmd && rb_req_i.strb[0] && rb_req_i.wdata[CmdAbortBit];
  assign ack_take = accept && wr_req && is_cmd && rb_req_i.strb[0] && rb_req_i.wdata[CmdAckBit]
                    && !rb_req_i.wdata[CmdAbortBit] && (state_q == CTQ_DONE);
  assign clr_overflow_take = accept && wr_req && is_cmd && rb_req_i.strb[0]
                             && rb_req_i.wdata[CmdClrOverflowBit];

  // Bytes without strobe are pushed as 0.
  always_comb begin : p_push_data
    for (int b = 0; b < 4; b++) begin
      wr_data_o[8*b+:8] = rb_req_i.strb[b] ? rb_req_i.wdata[8*b+:8] : 8'h00;
    end
  end

  assign wr_en_o  = push_take;
  assign wr_idx_o = wr_idx_q;

  // ------------------------------- per-hart view -------------------------------------------
  logic in_transfer;  // ACTIVE or DONE: the mask names the destinations
  logic [N-1:0] hit_sel;
  logic [N-1:0] pop_sel;
  logic pop_any;
  logic [N-1:0] lagging;  // destinations that have not read the oldest entry
  logic free;
  logic [N-1:0] advance;  // read pointer and available count of the hart move on

  assign in_transfer = (state_q == CTQ_ACTIVE) || (state_q == CTQ_DONE);
  assign abort_o = (state_q == CTQ_ABORTED) || abort_take;
  assign aborted_o = (state_q == CTQ_ABORTED);

  for (genvar h = 0; h < N; h++) begin : gen_view
    localparam hart_id_t HartId = hart_id_t'(h + 1);

    assign dest_o[h] = mask_q[h] && in_transfer;
    assign avail_cnt_o[h] = avail_q[h];
    assign exhausted_o[h] = in_transfer && (push_left_q == '0) && (avail_q[h] == '0);
    // Hit path only in broadcast: a shared stream cannot be read speculatively by two harts.
    assign peek_avail_o[h][0] = bcast_q && (state_q == CTQ_ACTIVE) && mask_q[h]
                                && (avail_q[h] != '0);
    assign peek_avail_o[h][1] = bcast_q && (state_q == CTQ_ACTIVE) && mask_q[h]
                                && (avail_q[h][CntW-1:1] != '0);
    // A commit takes effect while the word is there; an abort in the same cycle wins.
    assign hit_sel[h] = pop_valid_i && (pop_hart_i == HartId) && peek_avail_o[h][0] && !abort_take;
    assign lagging[h] = mask_q[h] && (avail_q[h] == level_q);
  end

  assign rd_idx_o = rd_idx_q;
  assign hit_take_o = |hit_sel;
  assign pop_sel = hit_sel | (fp_take_i ? fp_sel_i : '0);
  assign pop_any = |pop_sel;
  // Readers go in order, so only the oldest entry can free; it frees when the popping hart is
  // the last destination that had not read it (shared stream: every pop frees its entry).
  assign free = pop_any && (!bcast_q || ((lagging & ~pop_sel) == '0));
  assign advance = bcast_q ? pop_sel : (pop_any ? mask_q : '0);

  // ------------------------------- next state: transfer ------------------------------------
  logic done_take;  // the pop of this cycle frees the last entry of the transfer

  assign done_take = (state_q == CTQ_ACTIVE) && free && (level_q == CntW'(1))
                     && (push_left_q == '0);

  always_comb begin : p_state
    state_d = state_q;
    if (abort_take) begin
      state_d = CTQ_ABORTED;
    end else if (config_take) begin
      state_d = (config_new.count == '0) ? CTQ_DONE : CTQ_ACTIVE;
    end else if (done_take) begin
      state_d = CTQ_DONE;
    end else if (ack_take) begin
      state_d = CTQ_IDLE;
    end
  end

  always_comb begin : p_push_left
    push_left_d = push_left_q;
    if (abort_take) begin
      push_left_d = '0;
    end else if (config_take) begin
      push_left_d = config_new.count;
    end else if (push_take) begin
      push_left_d = push_left_q - 1'b1;
    end
  end

  always_comb begin : p_started
    started_d = started_q;
    if (abort_take || config_take) begin
      started_d = 1'b0;
    end else if (push_take) begin
      started_d = 1'b1;
    end
  end

  // Overflow: set by a refused push, cleared by CMD bit 2 or an abort (one request per cycle, so
  // a set and a clear never meet). A CONFIG keeps it.
  always_comb begin : p_overflow
    overflow_d = overflow_q;
    if (abort_take || clr_overflow_take) begin
      overflow_d = 1'b0;
    end else if (push_refused) begin
      overflow_d = 1'b1;
    end
  end

  // ------------------------------- next state: pointers and counts -------------------------
  logic restart;  // CONFIG or abort: empty queue, pointers and counts back to 0

  assign restart = abort_take || config_take;

  always_comb begin : p_wr_idx
    wr_idx_d = wr_idx_q;
    if (restart) begin
      wr_idx_d = '0;
    end else if (push_take) begin
      wr_idx_d = wr_idx_q + 1'b1;  // wraps modulo E (a power of two)
    end
  end

  always_comb begin : p_level
    level_d = level_q;
    if (restart) begin
      level_d = '0;
    end else if (push_take && !free) begin
      level_d = level_q + 1'b1;
    end else if (free && !push_take) begin
      level_d = level_q - 1'b1;
    end
  end

  for (genvar h = 0; h < N; h++) begin : gen_hart_next
    always_comb begin : p_rd_idx
      rd_idx_d[h] = rd_idx_q[h];
      if (restart) begin
        rd_idx_d[h] = '0;
      end else if (advance[h]) begin
        rd_idx_d[h] = rd_idx_q[h] + 1'b1;
      end
    end

    always_comb begin : p_avail
      logic inc;
      inc = push_take && mask_q[h];
      avail_d[h] = avail_q[h];
      if (restart) begin
        avail_d[h] = '0;
      end else if (inc && !advance[h]) begin
        avail_d[h] = avail_q[h] + 1'b1;
      end else if (advance[h] && !inc) begin
        avail_d[h] = avail_q[h] - 1'b1;
      end
    end

    // Hand-over: raised by the first push of the transfer, lowered by the hart's first answered
    // pop, an abort, a CONFIG or the end of the transfer (a clear wins over the raise).
    always_comb begin : p_handover
      handover_d[h] = handover_q[h];
      if (push_take && !started_q && mask_q[h]) begin
        handover_d[h] = 1'b1;
      end
      if (restart || done_take || hit_sel[h] || fp_answer_i[h]) begin
        handover_d[h] = 1'b0;
      end
    end
  end

  assign handover_irq_o = handover_q;
  assign done_irq_o = (state_q == CTQ_DONE);

  // ------------------------------- register response ---------------------------------------
  ctq_status_t status_word;

  always_comb begin : p_status_word
    status_word = '0;
    status_word.push_left = push_left_q;
    status_word.overflow = overflow_q;
    status_word.aborted = (state_q == CTQ_ABORTED);
    status_word.done = (state_q == CTQ_DONE);
    status_word.busy = (state_q == CTQ_ACTIVE);
    status_word.level = LevelW'(level_q);
  end

  always_comb begin : p_rsp
    rsp_d = '0;
    if (wr_req) begin
      if (is_config) begin
        rsp_d.error = !config_take;
      end else if (is_push) begin
        rsp_d.error = !push_take;
      end else begin
        rsp_d.error = !(is_cmd || is_status);
      end
    end else begin
      if (is_config) begin
        rsp_d.rdata = config_cur;
      end else if (is_status) begin
        rsp_d.rdata = status_word;
      end else begin
        rsp_d.error = !(is_push || is_cmd);
      end
    end
  end

  assign rb_rsp_valid_o = rsp_valid_q;
  assign rb_rsp_o = rsp_q;

  // ------------------------------- triplicated registers -----------------------------------
  assign state_raw_d = state_d;
  assign state_q = ctq_state_e'(state_raw_q);

  idscp_tmr_reg #(
      .Width(2),
      .ResetValue(CTQ_IDLE)
  ) u_state (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (state_raw_d),
      .q_o   (state_raw_q),
      .err_o (err_fixed[ErrState])
  );

  // CONFIG fields: loaded by an accepted CONFIG write.
  idscp_tmr_reg #(
      .Width(N)
  ) u_mask (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (config_take),
      .d_i   (config_new.mask[N:1]),
      .q_o   (mask_q),
      .err_o (err_fixed[ErrMask])
  );

  idscp_tmr_reg #(
      .Width(CountW)
  ) u_count (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (config_take),
      .d_i   (config_new.count),
      .q_o   (count_q),
      .err_o (err_fixed[ErrCount])
  );

  idscp_tmr_reg #(
      .Width(1)
  ) u_bcast (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (config_take),
      .d_i   (config_new.bcast),
      .q_o   (bcast_q),
      .err_o (err_fixed[ErrBcast])
  );

  idscp_tmr_reg #(
      .Width(CountW)
  ) u_push_left (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (push_left_d),
      .q_o   (push_left_q),
      .err_o (err_fixed[ErrPushLeft])
  );

  idscp_tmr_reg #(
      .Width(1)
  ) u_started (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (started_d),
      .q_o   (started_q),
      .err_o (err_fixed[ErrStarted])
  );

  idscp_tmr_reg #(
      .Width(1)
  ) u_overflow (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (overflow_d),
      .q_o   (overflow_q),
      .err_o (err_fixed[ErrOverflow])
  );

  idscp_tmr_reg #(
      .Width(IdxW)
  ) u_wr_idx (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (wr_idx_d),
      .q_o   (wr_idx_q),
      .err_o (err_fixed[ErrWrIdx])
  );

  idscp_tmr_reg #(
      .Width(CntW)
  ) u_level (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (level_d),
      .q_o   (level_q),
      .err_o (err_fixed[ErrLevel])
  );

  idscp_tmr_reg #(
      .Width(N)
  ) u_handover (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (handover_d),
      .q_o   (handover_q),
      .err_o (err_fixed[ErrHandover])
  );

  for (genvar h = 0; h < N; h++) begin : gen_hart_regs
    idscp_tmr_reg #(
        .Width(IdxW)
    ) u_rd_idx (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (1'b1),
        .d_i   (rd_idx_d[h]),
        .q_o   (rd_idx_q[h]),
        .err_o (err_rd_idx[h])
    );

    idscp_tmr_reg #(
        .Width(CntW)
    ) u_avail (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (1'b1),
        .d_i   (avail_d[h]),
        .q_o   (avail_q[h]),
        .err_o (err_avail[h])
    );
  end

  idscp_tmr_reg #(
      .Width(1)
  ) u_rsp_valid (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (accept),
      .q_o   (rsp_valid_q),
      .err_o (err_fixed[ErrRspValid])
  );

  // Response payload: datapath register, loaded with each accepted request.
  idscp_tmr_reg #(
      .Width(RspW)
  ) u_rsp (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (accept),
      .d_i   (rsp_d),
      .q_o   (rsp_q),
      .err_o (err_fixed[ErrRsp])
  );

  assign err_o = (|err_fixed) || (|err_rd_idx) || (|err_avail);

  // ------------------------------- assertions ----------------------------------------------
  `IDSCP_ASSERT_HANDSHAKE(a_rb_req_hs, rb_req_valid_i, rb_req_ready_o, rb_req_i, clk_i, rst_ni)
  // A push to a full queue never holds the port: it is answered with an error in t + 1.
  `IDSCP_ASSERT(a_rb_ready_always, rb_req_ready_o, clk_i, rst_ni)
  `IDSCP_ASSERT(a_full_push_refused,
                push_refused |=> (rb_rsp_valid_o && rb_rsp_o.error && overflow_q), clk_i, rst_ni)
  `IDSCP_ASSERT_IMPLY(a_full_push_not_stored, push_refused,
                      !wr_en_o && (push_left_d == push_left_q), clk_i, rst_ni)
  `IDSCP_ASSERT(a_rsp_follows_accept, rsp_valid_q == $past(accept), clk_i, rst_ni)
  `IDSCP_ASSERT_ONEHOT0(a_one_pop_per_cycle, pop_sel, clk_i, rst_ni)
  `IDSCP_ASSERT(a_hit_or_fp_pop, !(hit_take_o && fp_take_i), clk_i, rst_ni)
  `IDSCP_ASSERT_IMPLY(a_fp_take_onehot, fp_take_i, $onehot(fp_sel_i), clk_i, rst_ni)
  `IDSCP_ASSERT_IMPLY(a_pop_only_active, pop_any, state_q == CTQ_ACTIVE, clk_i, rst_ni)
  `IDSCP_ASSERT(a_level_bound, level_q <= CntW'(E), clk_i, rst_ni)
  `IDSCP_ASSERT_IMPLY(a_push_not_full, push_take, !full, clk_i, rst_ni)
  `IDSCP_ASSERT_IMPLY(a_free_not_empty, free, level_q != '0, clk_i, rst_ni)
  `IDSCP_ASSERT_IMPLY(a_idle_empty, state_q != CTQ_ACTIVE, level_q == '0, clk_i, rst_ni)

  for (genvar h = 0; h < N; h++) begin : gen_hart_assert
    // Pointer and count consistency: a destination's read pointer trails the write pointer by
    // its available count; in the shared stream every destination sees the whole level.
    `IDSCP_ASSERT_IMPLY(a_rd_ptr_consistent, mask_q[h] && (state_q == CTQ_ACTIVE),
                        rd_idx_q[h] == IdxW'(wr_idx_q - IdxW'(avail_q[h])), clk_i, rst_ni)
    `IDSCP_ASSERT_IMPLY(a_shared_avail_is_level, !bcast_q && mask_q[h] && in_transfer,
                        avail_q[h] == level_q, clk_i, rst_ni)
    // No entry is freed before every broadcast destination read it: no destination has more
    // unread words than the queue holds.
    `IDSCP_ASSERT_IMPLY(a_no_early_free, mask_q[h], avail_q[h] <= level_q, clk_i, rst_ni)
    `IDSCP_ASSERT_IMPLY(a_not_dest_empty, !mask_q[h], avail_q[h] == '0, clk_i, rst_ni)
    `IDSCP_ASSERT_IMPLY(a_pop_has_word, pop_sel[h], avail_q[h] != '0 && mask_q[h], clk_i, rst_ni)
  end

endmodule
