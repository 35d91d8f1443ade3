// idscp_ctq_fp: hart fast-page responder (CTQ_POP, CTQ_STATUS, HEARTBEAT).
// Function: decodes fast-page requests of the compute harts on addr[10:2]. A CTQ_POP takes the
// word at the hart's read pointer when one is available and no hit-path commit takes the pop of
// the cycle; otherwise it waits in the one waiting-pop slot and is checked again every cycle. A
// pop is answered with an error after an abort, when the hart is not a destination, while the
// hart is cancelled (hart_cancel_i) or when the hart's words are exhausted. CTQ_STATUS returns
// the hart's available count, destination and aborted bits; HEARTBEAT pulses hb_set_o.
// Handshakes: fp_req valid/ready, ready low while a pop waits (responses stay in request order:
// the response carries no hart); fp_rsp a one-cycle pulse, never back-pressured.
// Latency: response in the cycle after acceptance, or one cycle after a waiting pop takes a word
// or is cancelled; hb_set_o in the cycle after acceptance.
`include "idscp_assert.svh"

module idscp_ctq_fp #(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain,
    localparam int unsigned N = Cfg.num_cmp_harts,
    localparam int unsigned CntW = $clog2(Cfg.ctq_entries) + 1
) (
    // Clock and reset
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // Fast-page bus
    input  logic                                 fp_req_valid_i,
    output logic                                 fp_req_ready_o,
    input  idscp_pkg::rb_req_t                   fp_req_i,
    output logic                                 fp_rsp_valid_o,
    output idscp_pkg::rb_rsp_t                   fp_rsp_o,
    // Restart or quiesce of a compute hart (index hart id - 1)
    input  logic               [N-1:0]           hart_cancel_i,
    // Queue view (index hart id - 1)
    input  logic               [N-1:0]           dest_i,
    input  logic               [N-1:0][CntW-1:0] avail_cnt_i,
    input  logic               [N-1:0]           exhausted_i,
    input  idscp_pkg::word_t   [N-1:0]           word0_i,
    input  logic                                 abort_i,
    // The state is ABORTED (CTQ_STATUS shows the state of the cycle, as STATUS does)
    input  logic                                 aborted_i,
    input  logic                                 hit_take_i,
    // Pop of this cycle (one-hot hart) and POP answers per hart
    output logic                                 fp_take_o,
    output logic               [N-1:0]           fp_sel_o,
    output logic               [N-1:0]           fp_answer_o,
    // Heartbeat pulses
    output logic               [N-1:0]           hb_set_o,
    // Voter disagreement of any register of this module in this cycle
    output logic                                 err_o
);

  import idscp_pkg::*;
  import idscp_regmap_pkg::*;
  import idscp_ctq_pkg::*;

  localparam int unsigned RspW = $bits(rb_rsp_t);

  `IDSCP_STATIC_ASSERT(gen_cfg_check, idscp_cfg_pkg::cfg_check(Cfg), "illegal configuration")

  typedef enum int unsigned {
    ErrWait     = 0,
    ErrWaitSel  = 1,
    ErrRspValid = 2,
    ErrRsp      = 3,
    ErrHb       = 4,
    NumErr      = 5
  } err_idx_e;

  logic [NumErr-1:0] err_reg;

  logic wait_d;
  logic wait_q;
  logic [N-1:0] wait_sel_q;  // one-hot hart of the waiting pop
  logic rsp_valid_d;
  logic rsp_valid_q;
  rb_rsp_t rsp_d;
  rb_rsp_t rsp_q;
  logic [N-1:0] hb_d;
  logic [N-1:0] hb_q;

  // ------------------------------- request decode ------------------------------------------
  logic [FastPageBits-1:0] fp_offset;
  logic [N-1:0] req_sel;  // one-hot hart of the request; 0 for hart 0 or a hart above N
  logic req_ok;
  ctq_fp_kind_e req_kind;
  logic accept;

  // Word offset: addr[1:0] of a byte or halfword access only selects bytes of the word.
  assign fp_offset = {fp_req_i.addr[FastPageBits-1:2], 2'b00};

  for (genvar h = 0; h < N; h++) begin : gen_req_sel
    assign req_sel[h] = (fp_req_i.hart == hart_id_t'(h + 1));
  end

  // The load-store unit routes only fast-page addresses here; data and strobes are not used.
  logic unused_req_fields;
  assign unused_req_fields = ^{
    fp_req_i.addr[AddrW-1:FastPageBits], fp_req_i.addr[1:0], fp_req_i.strb, fp_req_i.wdata
  };

  assign req_ok = (fp_req_i.master == RB_MST_CMP) && (req_sel != '0);

  always_comb begin : p_req_kind
    req_kind = FP_KIND_BAD;
    if (req_ok) begin
      if (fp_offset == FP_CTQ_POP && !fp_req_i.write) begin
        req_kind = FP_KIND_POP;
      end else if (fp_offset == FP_CTQ_STATUS && !fp_req_i.write) begin
        req_kind = FP_KIND_STATUS;
      end else if (fp_offset == FP_HEARTBEAT && fp_req_i.write) begin
        req_kind = FP_KIND_HB;
      end
    end
  end

  // A waiting pop holds the bus: the next response must be that pop's.
  assign fp_req_ready_o = !wait_q;
  assign accept = fp_req_valid_i && fp_req_ready_o;

  // ------------------------------- pop of this cycle ---------------------------------------
  logic pop_active;  // a waiting pop, or a POP accepted in this cycle
  logic [N-1:0] pop_sel;
  logic pop_dest;
  logic pop_cancel;
  logic pop_exhausted;
  logic pop_avail;
  logic pop_error;
  logic pop_take;
  word_t pop_word;

  assign pop_active = wait_q || (accept && (req_kind == FP_KIND_POP));
  assign pop_sel = wait_q ? wait_sel_q : req_sel;
  assign pop_dest = |(pop_sel & dest_i);
  assign pop_cancel = |(pop_sel & hart_cancel_i);
  assign pop_exhausted = |(pop_sel & exhausted_i);

  always_comb begin : p_pop_view
    pop_avail = 1'b0;
    pop_word  = '0;
    for (int unsigned h = 0; h < N; h++) begin
      if (pop_sel[h]) begin
        pop_avail = (avail_cnt_i[h] != '0);
        pop_word  = word0_i[h];
      end
    end
  end

  assign pop_error = abort_i || !pop_dest || pop_cancel || pop_exhausted;
  // One pop per cycle: a hit-path commit of this cycle goes first.
  assign pop_take = pop_active && !pop_error && pop_avail && !hit_take_i;

  assign fp_take_o = pop_take;
  assign fp_sel_o = pop_take ? pop_sel : '0;
  assign fp_answer_o = (pop_active && (pop_take || pop_error)) ? pop_sel : '0;

  // ------------------------------- next state ----------------------------------------------
  assign wait_d = pop_active && !pop_take && !pop_error;

  always_comb begin : p_rsp_valid
    rsp_valid_d = 1'b0;
    if (wait_q) begin
      rsp_valid_d = !wait_d;
    end else if (accept) begin
      rsp_valid_d = !wait_d;
    end
  end

  ctq_fp_status_t status_word;

  always_comb begin : p_status_word
    status_word = '0;
    status_word.aborted = aborted_i;
    status_word.dest = |(req_sel & dest_i);
    for (int unsigned h = 0; h < N; h++) begin
      if (req_sel[h] && dest_i[h]) begin
        status_word.avail = LevelW'(avail_cnt_i[h]);
      end
    end
  end

  always_comb begin : p_rsp
    rsp_d = '0;
    if (pop_active) begin
      rsp_d.error = pop_error;
      rsp_d.rdata = pop_take ? pop_word : '0;
    end else begin
      unique case (req_kind)
        FP_KIND_STATUS: rsp_d.rdata = status_word;
        FP_KIND_HB: rsp_d.rdata = '0;
        default: rsp_d.error = 1'b1;
      endcase
    end
  end

  assign hb_d = (accept && (req_kind == FP_KIND_HB)) ? req_sel : '0;

  assign fp_rsp_valid_o = rsp_valid_q;
  assign fp_rsp_o = rsp_q;
  assign hb_set_o = hb_q;

  // ------------------------------- triplicated registers -----------------------------------
  idscp_tmr_reg #(
      .Width(1)
  ) u_wait (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (wait_d),
      .q_o   (wait_q),
      .err_o (err_reg[ErrWait])
  );

  // Hart of the waiting pop: loaded when a new pop starts to wait.
  idscp_tmr_reg #(
      .Width(N)
  ) u_wait_sel (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (wait_d && !wait_q),
      .d_i   (req_sel),
      .q_o   (wait_sel_q),
      .err_o (err_reg[ErrWaitSel])
  );

  idscp_tmr_reg #(
      .Width(1)
  ) u_rsp_valid (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (rsp_valid_d),
      .q_o   (rsp_valid_q),
      .err_o (err_reg[ErrRspValid])
  );

  // Response payload: datapath register, loaded with each response.
  idscp_tmr_reg #(
      .Width(RspW)
  ) u_rsp (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (rsp_valid_d),
      .d_i   (rsp_d),
      .q_o   (rsp_q),
      .err_o (err_reg[ErrRsp])
  );

  idscp_tmr_reg #(
      .Width(N)
  ) u_hb (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (hb_d),
      .q_o   (hb_q),
      .err_o (err_reg[ErrHb])
  );

  assign err_o = |err_reg;

  // ------------------------------- assertions ----------------------------------------------
  `IDSCP_ASSERT_HANDSHAKE(a_fp_req_hs, fp_req_valid_i, fp_req_ready_o, fp_req_i, clk_i, rst_ni)
  `IDSCP_ASSERT_IMPLY(a_wait_one_hart, wait_q, $onehot(wait_sel_q), clk_i, rst_ni)
  `IDSCP_ASSERT_ONEHOT0(a_fp_sel_onehot, fp_sel_o, clk_i, rst_ni)
  `IDSCP_ASSERT_ONEHOT0(a_fp_answer_onehot, fp_answer_o, clk_i, rst_ni)
  `IDSCP_ASSERT_ONEHOT0(a_hb_onehot, hb_q, clk_i, rst_ni)
  `IDSCP_ASSERT(a_hb_pulse, hb_q == $past(hb_d), clk_i, rst_ni)
  // Exactly one response for every accepted request, in order: a waiting pop is the only
  // request outstanding past its acceptance cycle.
  `IDSCP_ASSERT(a_rsp_once, rsp_valid_q == (($past(accept) || $past(wait_q)) && !$past(wait_d)),
                clk_i, rst_ni)
  `IDSCP_ASSERT_IMPLY(a_no_take_while_hit, fp_take_o, !hit_take_i, clk_i, rst_ni)

endmodule
