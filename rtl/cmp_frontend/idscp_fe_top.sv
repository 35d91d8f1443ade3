// idscp_fe_top: instruction fetch front end of the multithreaded compute core (F1, F2).
// F1: round-robin fetch thread select over eligible harts, the hart's PC, I-cache lookup or ITCM
// request or fault block, BTB and gshare lookup, return-stack top, next-PC multiplexer. The ITCM
// request and the I-cache lookup port each have a registered turn, given round-robin to a hart
// that waits for the port, so that a port free only in single cycles is shared fairly.
// F2: I-cache answer (hit, data) or fault block, predecode, write the hart's fetch buffer; a
// miss returns the hart's PC to the block and waits for refill_done. ITCM blocks are written in
// the cycle of their TCM response (TcmRspLatency cycles after the grant).
// D: insn_o/insn_valid_o are each hart's aligned head instruction; insn_pop_i takes it.
// Redirects (X mispredict, W trap/restart; W wins for one hart) drop only that hart's buffer and
// in-flight fetches. Predictor training from update_i goes through a two-stage register pipeline.
// Latency: F1 in t, I-cache block visible on insn_o in t+2; redirect in t, new path from t+3.
// Performance-monitor taps (Cfg.zihpm): hpm_o per hart, registered (the F2 lookup, its miss and
// an empty fetch buffer of an enabled hart in cycle t are on hpm_o in t+1); 0 without zihpm.
// Clock gating (Cfg.clock_gating): each hart's fetch-buffer entries and return-stack entries are
// clocked through clock gates opened by fe_cg_en, open while the reset is asserted (front end
// chapter, section Clock gating).
`include "idscp_assert.svh"

module idscp_fe_top
  import idscp_pkg::*;
  import idscp_cmp_pkg::*;
  import idscp_fe_pkg::*;
#(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain,
    localparam int unsigned NumHarts = Cfg.num_cmp_harts
) (
    // Clock and reset; scan-test enable of the clock gates (Cfg.clock_gating)
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           test_en_i = 1'b0,
    // Pipeline control
    input  logic         [   NumHarts-1:0] fetch_en_i,
    input  fe_redirect_t                   redirect_x_i,
    input  fe_redirect_t                   redirect_w_i,
    input  fe_update_t                     update_i,
    // Head instructions to issue select
    output logic         [   NumHarts-1:0] insn_valid_o,
    output fe_insn_t     [   NumHarts-1:0] insn_o,
    input  logic         [   NumHarts-1:0] insn_pop_i,
    // I-cache lookup
    output logic                           ic_req_valid_o,
    input  logic                           ic_req_ready_i,
    output ic_req_t                        ic_req_o,
    input  logic                           ic_rsp_valid_i,
    input  ic_rsp_t                        ic_rsp_i,
    input  logic         [   NumHarts-1:0] ic_refill_done_i,
    // ITCM fetch through the TCM port
    output logic                           tcm_req_valid_o,
    input  logic                           tcm_req_ready_i,
    output tcm_req_t                       tcm_req_o,
    input  logic                           tcm_rsp_valid_i,
    input  tcm_rsp_t                       tcm_rsp_i,
    // Segment attributes and hart epochs
    input  seg_attr_t    [NumSegments-1:0] seg_attr_i,
    input  epoch_t       [   NumHarts-1:0] epoch_i,
    // Quiesce status
    output logic         [   NumHarts-1:0] idle_o,
    // Performance-monitor event taps per hart
    output fe_hpm_t      [   NumHarts-1:0] hpm_o
);

  `IDSCP_STATIC_ASSERT(g_cfg_check, idscp_cfg_pkg::cfg_check(Cfg), "idscp_fe_top: illegal Cfg")

  localparam int unsigned GsIdxW = $clog2(Cfg.gshare_entries);
  localparam int unsigned RasW = $clog2(Cfg.ras_entries);
  localparam int unsigned SelW = (NumHarts > 1) ? $clog2(NumHarts) : 1;
  localparam int unsigned BufBlocks = Cfg.fetch_buf_entries;
  localparam hw_idx_t LastHw = hw_idx_t'(HwPerBlock - 1);

  // ------------------------------------------------------------------ per-hart state
  addr_t pc_q[NumHarts];
  addr_t pc_d[NumHarts];
  logic [GhrW-1:0] ghr_q[NumHarts];
  logic [GhrW-1:0] ghr_d[NumHarts];
  logic [NumHarts-1:0] wait_q;  // waiting for an I-cache refill
  logic [NumHarts-1:0] wait_d;
  logic [NumHarts-1:0] stop_q;  // a faulting block was fetched: wait for a redirect
  logic [NumHarts-1:0] stop_d;
  logic [NumHarts-1:0] nopred_q;  // next fetch without prediction (after a misfetch)
  logic [NumHarts-1:0] nopred_d;

  // Events per hart in this cycle.
  logic [NumHarts-1:0] redir_w;
  logic [NumHarts-1:0] redir_x;
  logic [NumHarts-1:0] repair;  // update_i mispredict: history and RAS pointer repair
  logic [NumHarts-1:0] misfetch;  // head cut by a misaligned prediction
  logic [NumHarts-1:0] miss;  // I-cache miss of a live F2 block
  logic [NumHarts-1:0] flush;  // drop buffer and in-flight fetches
  logic [NumHarts-1:0] kill;  // drop in-flight fetches (flush or miss)

  // Fetch buffers.
  logic [NumHarts-1:0] buf_wr;
  fe_buf_entry_t buf_wr_entry[NumHarts];
  logic [1:0] buf_count[NumHarts];
  logic [NumHarts-1:0] buf_stopped;  // the head was an instruction that W redirects
  addr_t mf_pc[NumHarts];
  logic [GhrW-1:0] mf_ghr[NumHarts];
  logic [RasPtrW-1:0] mf_ras_ptr[NumHarts];

  // Return stacks.
  addr_t ras_top[NumHarts];
  logic [RasW-1:0] ras_ptr[NumHarts];
  logic [NumHarts-1:0] ras_push;
  logic [NumHarts-1:0] ras_pop;
  logic [NumHarts-1:0] ras_set;
  logic [RasW-1:0] ras_set_ptr[NumHarts];
  logic [NumHarts-1:0] ras_wr;

  // ITCM fetch path.
  logic itcm_hold_busy;
  logic [NumHarts-1:0] itcm_live;
  logic [NumHarts-1:0] itcm_busy;
  logic [1:0] itcm_live_cnt[NumHarts];
  logic itcm_rsp_valid;
  fe_fetch_t itcm_rsp_fetch;
  dword_t itcm_rsp_data;
  logic itcm_rsp_error;

  // Predictor update pipeline registers.
  typedef struct packed {
    logic               valid;
    hart_idx_t          hart_idx;
    addr_t              pc;
    logic               compressed;
    cf_kind_e           kind;
    logic               taken;
    addr_t              target;
    logic               mispredict;
    logic [GhrW-1:0]    ghr;
    logic [RasPtrW-1:0] ras_ptr;
  } upd1_t;

  typedef struct packed {
    logic              valid;
    hart_idx_t         hart_idx;
    block_addr_t       end_block;
    hw_idx_t           end_off;
    cf_kind_e          kind;
    logic              taken;
    logic              mispredict;
    addr_t             target;
    logic [GsIdxW-1:0] gs_idx;
    logic              ras_wr;
    logic [RasW-1:0]   ras_idx;
    addr_t             ret_addr;
  } upd2_t;

  upd1_t                     u1_q;
  upd1_t                     u1_d;
  upd2_t                     u2_q;
  upd2_t                     u2_d;
  logic                      u2_btb_alloc;
  logic                      u2_btb_inval;
  logic       [NumHarts-1:0] mf_first;

  // ------------------------------------------------------------------ F1: thread select
  fetch_src_e                src          [NumHarts];
  logic       [NumHarts-1:0] room;
  logic       [NumHarts-1:0] eligible;
  logic       [NumHarts-1:0] f1_gnt;
  logic       [    SelW-1:0] f1_sel;
  logic                      f1_fire;
  logic                      f1_live;
  logic       [NumHarts-1:0] f2_live_hart;

  // Eligible but for the state of the port of its source, and the port turns (below).
  logic       [NumHarts-1:0] want;
  logic       [NumHarts-1:0] itcm_want;
  logic       [NumHarts-1:0] ic_want;
  logic       [NumHarts-1:0] itcm_allow;
  logic       [NumHarts-1:0] ic_allow;
  logic       [NumHarts-1:0] itcm_turn_q;
  logic       [NumHarts-1:0] ic_turn_q;

  typedef struct packed {
    logic      valid;
    logic      kill;
    logic      fault;
    fe_fetch_t fetch;
  } f2_t;

  f2_t f2_q;
  f2_t f2_d;

  always_comb begin
    for (int unsigned h = 0; h < NumHarts; h++) begin
      src[h] = fetch_src_of(pc_q[h], seg_attr_i, Cfg.itcm_bytes);
      f2_live_hart[h] = f2_q.valid && !f2_q.kill && (f2_q.fetch.hart_idx == hart_idx_t'(h));
      // Buffer room counts blocks in flight: the buffer can never overflow.
      room[h] = ({1'b0, buf_count[h]} + {2'b0, f2_live_hart[h]} + {1'b0, itcm_live_cnt[h]}) <
                3'(BufBlocks);
      want[h] = fetch_en_i[h] && !wait_q[h] && !stop_q[h] && !buf_stopped[h] && room[h];
      itcm_want[h] = want[h] && (src[h] == FETCH_ITCM);
      ic_want[h] = want[h] && (src[h] == FETCH_CACHE) && !itcm_live[h];
      // A port's turn (below) lets only its hart use the port; a cache turn also keeps the ITCM
      // harts out while the lookup port is ready. The masks come from flops.
      eligible[h] = want[h];
      case (src[h])
        FETCH_CACHE: eligible[h] &= ic_req_ready_i && !itcm_live[h] && ic_allow[h];
        FETCH_ITCM:
        eligible[h] &= !itcm_hold_busy && itcm_allow[h] && !((ic_turn_q != '0) && ic_req_ready_i);
        default: eligible[h] &= !itcm_live[h];
      endcase
    end
  end

  assign itcm_allow = (itcm_turn_q == '0) ? '1 : itcm_turn_q;
  assign ic_allow   = (ic_turn_q == '0) ? '1 : ic_turn_q;

  idscp_rr_arb #(
      .N(NumHarts)
  ) u_fetch_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (eligible),
      .advance_i(f1_fire),
      .gnt_o    (f1_gnt),
      .gnt_idx_o(f1_sel)
  );

  assign f1_fire = |eligible;

  // Port turns. A hart that wants a port that is not free (the ITCM holding register busy, the
  // I-cache lookup port not ready) may be given that port's turn, round-robin among the waiting
  // harts by a pointer of the port's own, while no turn of that port is held. The turn is kept
  // until the hart is selected for that port or no longer wants it (stalled, sleeping,
  // redirected elsewhere); meanwhile no other hart may use the port. So a hart cannot lose a port
  // that is free only in single cycles to the harts that the fetch pointer reaches first.
  logic [NumHarts-1:0] itcm_take;
  logic [NumHarts-1:0] ic_take;
  logic [NumHarts-1:0] itcm_wait;
  logic [NumHarts-1:0] ic_wait;
  logic [NumHarts-1:0] itcm_turn_new;
  logic [NumHarts-1:0] ic_turn_new;
  logic [NumHarts-1:0] itcm_turn_d;
  logic [NumHarts-1:0] ic_turn_d;
  logic [    SelW-1:0] unused_itcm_turn_idx;
  logic [    SelW-1:0] unused_ic_turn_idx;

  always_comb begin
    for (int unsigned h = 0; h < NumHarts; h++) begin
      itcm_take[h] = f1_fire && (f1_sel == SelW'(h)) && (src[h] == FETCH_ITCM);
      ic_take[h]   = f1_fire && (f1_sel == SelW'(h)) && (src[h] == FETCH_CACHE);
    end
  end

  assign itcm_wait = (itcm_turn_q == '0) ? (itcm_want & {NumHarts{itcm_hold_busy}}) : '0;
  assign ic_wait   = (ic_turn_q == '0) ? (ic_want & {NumHarts{!ic_req_ready_i}}) : '0;

  idscp_rr_arb #(
      .N(NumHarts)
  ) u_itcm_turn_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (itcm_wait),
      .advance_i(1'b1),
      .gnt_o    (itcm_turn_new),
      .gnt_idx_o(unused_itcm_turn_idx)
  );

  idscp_rr_arb #(
      .N(NumHarts)
  ) u_ic_turn_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (ic_wait),
      .advance_i(1'b1),
      .gnt_o    (ic_turn_new),
      .gnt_idx_o(unused_ic_turn_idx)
  );

  assign itcm_turn_d = (itcm_turn_q & itcm_want & ~itcm_take) | itcm_turn_new;
  assign ic_turn_d   = (ic_turn_q & ic_want & ~ic_take) | ic_turn_new;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      itcm_turn_q <= '0;
      ic_turn_q   <= '0;
    end else begin
      itcm_turn_q <= itcm_turn_d;
      ic_turn_q   <= ic_turn_d;
    end
  end

  // ------------------------------------------------------------------ F1: prediction
  addr_t                 sel_pc;
  fetch_src_e            sel_src;
  logic       [GhrW-1:0] sel_ghr;
  addr_t                 sel_ras_top;
  logic       [RasW-1:0] sel_ras_ptr;
  logic                  sel_nopred;
  logic                  btb_hit;
  hw_idx_t               btb_off;
  cf_kind_e              btb_kind;
  addr_t                 btb_target;
  logic                  gs_taken;
  logic                  pred_hit;
  logic                  pred_taken;
  addr_t                 pred_target;
  addr_t                 pc_plus8;
  addr_t                 next_pc;
  addr_t                 ret_addr;
  logic                  f1_push;
  logic                  f1_pop;
  logic       [GhrW-1:0] f1_ghr_next;
  fe_fetch_t             f1_fetch;

  assign sel_pc      = pc_q[f1_sel];
  assign sel_src     = src[f1_sel];
  assign sel_ghr     = ghr_q[f1_sel];
  assign sel_ras_top = ras_top[f1_sel];
  assign sel_ras_ptr = ras_ptr[f1_sel];
  assign sel_nopred  = nopred_q[f1_sel];

  idscp_fe_btb #(
      .Cfg(Cfg)
  ) u_btb (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .lk_hart_i   (hart_idx_t'(f1_sel)),
      .lk_block_i  (sel_pc[AddrW-1:BlockOffW]),
      .lk_start_i  (sel_pc[BlockOffW-1:1]),
      .lk_hit_o    (btb_hit),
      .lk_off_o    (btb_off),
      .lk_kind_o   (btb_kind),
      .lk_target_o (btb_target),
      .upd_alloc_i (u2_btb_alloc),
      .upd_inval_i (u2_btb_inval),
      .upd_hart_i  (u2_q.hart_idx),
      .upd_block_i (u2_q.end_block),
      .upd_off_i   (u2_q.end_off),
      .upd_kind_i  (u2_q.kind),
      .upd_target_i(u2_q.target)
  );

  idscp_fe_gshare #(
      .Cfg(Cfg)
  ) u_gshare (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rd_idx_i   (sel_pc[BlockOffW+:GsIdxW] ^ sel_ghr[GsIdxW-1:0]),
      .rd_taken_o (gs_taken),
      .upd_valid_i(u2_q.valid && (u2_q.kind == CF_BRANCH)),
      .upd_idx_i  (u2_q.gs_idx),
      .upd_taken_i(u2_q.taken)
  );

  // PC + 8 in parallel with the lookups; only the next-PC multiplexer follows them.
  assign pc_plus8 = {sel_pc[AddrW-1:BlockOffW] + 1'b1, BlockOffW'(0)};
  assign pred_hit = btb_hit && !sel_nopred;
  assign pred_taken = pred_hit && ((btb_kind != CF_BRANCH) || gs_taken);
  assign pred_target = (btb_kind == CF_RET) ? sel_ras_top : btb_target;
  assign next_pc = pred_taken ? pred_target : pc_plus8;
  // Return address of a call: the halfword after its last one (a multiplexer, no adder).
  assign ret_addr   = (btb_off == LastHw) ? pc_plus8 :
                      {sel_pc[AddrW-1:BlockOffW], btb_off + 1'b1, 1'b0};
  assign f1_push = pred_hit && (btb_kind == CF_CALL);
  assign f1_pop = pred_hit && (btb_kind == CF_RET);
  assign f1_ghr_next = pred_hit ? {sel_ghr[GhrW-2:0], pred_taken} : sel_ghr;

  always_comb begin
    f1_fetch              = '0;
    f1_fetch.hart_idx     = hart_idx_t'(f1_sel);
    f1_fetch.pc           = sel_pc;
    f1_fetch.pred.hit     = pred_hit;
    f1_fetch.pred.taken   = pred_taken;
    f1_fetch.pred.off     = btb_off;
    f1_fetch.pred.target  = pred_taken ? pred_target : '0;
    f1_fetch.pred.ghr     = sel_ghr;
    f1_fetch.pred.ras_ptr = RasPtrW'(sel_ras_ptr);
  end

  // A fetch of a hart that is redirected, refetched or replayed in the same cycle is killed.
  assign f1_live = f1_fire && !kill[f1_sel];

  // I-cache lookup.
  assign ic_req_valid_o = f1_fire && (sel_src == FETCH_CACHE);
  always_comb begin
    ic_req_o       = '0;
    ic_req_o.hart  = hart_id_t'(f1_sel) + 1'b1;
    ic_req_o.addr  = {sel_pc[AddrW-1:BlockOffW], BlockOffW'(0)};
    ic_req_o.epoch = epoch_i[f1_sel];
  end

  // F2 register: I-cache and fault blocks.
  always_comb begin
    f2_d       = '0;
    f2_d.valid = f1_fire && (sel_src != FETCH_ITCM);
    f2_d.kill  = kill[f1_sel];
    f2_d.fault = (sel_src == FETCH_FAULT);
    f2_d.fetch = f1_fetch;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f2_q <= '0;
    end else begin
      f2_q <= f2_d;
    end
  end

  idscp_fe_itcm_fetch #(
      .Cfg(Cfg)
  ) u_itcm (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .f1_valid_i     (f1_fire && (sel_src == FETCH_ITCM)),
      .f1_fetch_i     (f1_fetch),
      .kill_i         (kill),
      .hold_busy_o    (itcm_hold_busy),
      .live_o         (itcm_live),
      .busy_o         (itcm_busy),
      .live_cnt_o     (itcm_live_cnt),
      .rsp_valid_o    (itcm_rsp_valid),
      .rsp_fetch_o    (itcm_rsp_fetch),
      .rsp_data_o     (itcm_rsp_data),
      .rsp_error_o    (itcm_rsp_error),
      .tcm_req_valid_o(tcm_req_valid_o),
      .tcm_req_ready_i(tcm_req_ready_i),
      .tcm_req_o      (tcm_req_o),
      .tcm_rsp_valid_i(tcm_rsp_valid_i),
      .tcm_rsp_i      (tcm_rsp_i)
  );

  // ------------------------------------------------------------------ F2: fetch-buffer write
  logic          f2_live;
  logic          f2_hit;
  fe_buf_entry_t f2_entry;
  fe_buf_entry_t itcm_entry;

  function automatic fe_buf_entry_t make_entry(block_addr_t block, hw_idx_t start, fe_pred_t pred,
                                               dword_t data, logic error);
    fe_buf_entry_t entry;
    hw_idx_t       last;
    last           = pred.taken ? pred.off : LastHw;
    entry.block    = block;
    entry.data     = data;
    entry.hw_valid = hw_range(start, last);
    for (int unsigned i = 0; i < HwPerBlock; i++) begin
      entry.is32[i] = (data[16*i+:2] == 2'b11);
      entry.sys[i]  = hw_redirects(data[16*i+:16]);
    end
    entry.error = error;
    entry.pred  = pred;
    return entry;
  endfunction

  assign f2_live = f2_q.valid && !f2_q.kill;
  assign f2_hit = f2_q.fault || (ic_rsp_valid_i && ic_rsp_i.hit);
  assign f2_entry = make_entry(
      f2_q.fetch.pc[AddrW-1:BlockOffW],
      f2_q.fetch.pc[BlockOffW-1:1],
      f2_q.fetch.pred,
      f2_q.fault ? '0 : ic_rsp_i.data,
      f2_q.fault || ic_rsp_i.error
  );
  assign itcm_entry = make_entry(
      itcm_rsp_fetch.pc[AddrW-1:BlockOffW],
      itcm_rsp_fetch.pc[BlockOffW-1:1],
      itcm_rsp_fetch.pred,
      itcm_rsp_data,
      itcm_rsp_error
  );

  always_comb begin
    for (int unsigned h = 0; h < NumHarts; h++) begin
      miss[h] = f2_live && !f2_hit && (f2_q.fetch.hart_idx == hart_idx_t'(h));
      buf_wr[h] = 1'b0;
      buf_wr_entry[h] = f2_entry;
      if (f2_live && f2_hit && (f2_q.fetch.hart_idx == hart_idx_t'(h))) begin
        buf_wr[h] = 1'b1;
      end else if (itcm_rsp_valid && (itcm_rsp_fetch.hart_idx == hart_idx_t'(h))) begin
        buf_wr[h]       = 1'b1;
        buf_wr_entry[h] = itcm_entry;
      end
    end
  end

  // ------------------------------------------------------------------ redirect events
  always_comb begin
    for (int unsigned h = 0; h < NumHarts; h++) begin
      redir_w[h] = redirect_w_i.valid && (redirect_w_i.hart == hart_id_t'(h + 1));
      redir_x[h] = redirect_x_i.valid && (redirect_x_i.hart == hart_id_t'(h + 1));
      repair[h]  = update_i.valid && update_i.mispredict &&
                   (update_i.hart == hart_id_t'(h + 1));
      flush[h]   = redir_w[h] || redir_x[h] || misfetch[h];
      kill[h]    = flush[h] || miss[h];
    end
  end

  // ------------------------------------------------------------------ fetch buffers, RAS
  // Clock gate of a hart's buffer and return-stack entries, from flops: the reset is asserted
  // (in_reset_q), the hart may fetch (and so pop), a block of the hart is in F2 or in the ITCM
  // fetch pipeline (killed or not), or the update pipeline's second stage rewrites one of its
  // return-stack entries. The reset term gives the return-stack entries clock edges in reset: a
  // reset low from power-up has no falling edge, and the simulator then takes their asynchronous
  // reset only at an edge of their clock. It is a local flop, set by the reset and cleared at the
  // first edge after the release, so that the reset tree (tens of thousands of pins) is not a
  // data input of the enables, which must settle in the first half of the cycle.
  logic [NumHarts-1:0] fe_cg_en;

  if (Cfg.clock_gating) begin : g_cg_reset
    logic in_reset_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        in_reset_q <= 1'b1;
      end else begin
        in_reset_q <= 1'b0;
      end
    end

    for (genvar h = 0; h < NumHarts; h++) begin : g_fe_cg
      assign fe_cg_en[h] = in_reset_q || fetch_en_i[h] || itcm_busy[h] || ras_wr[h] ||
                           (f2_q.valid && (f2_q.fetch.hart_idx == hart_idx_t'(h)));
    end
  end else begin : g_no_cg
    assign fe_cg_en = '1;
  end

  for (genvar h = 0; h < NumHarts; h++) begin : g_hart
    idscp_fe_fetch_buf #(
        .Cfg(Cfg)
    ) u_buf (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .cg_en_i           (fe_cg_en[h]),
        .test_en_i         (test_en_i),
        .flush_i           (flush[h]),
        .wr_valid_i        (buf_wr[h]),
        .wr_entry_i        (buf_wr_entry[h]),
        .head_valid_o      (insn_valid_o[h]),
        .head_o            (insn_o[h]),
        .pop_i             (insn_pop_i[h]),
        .count_o           (buf_count[h]),
        .stopped_o         (buf_stopped[h]),
        .misfetch_o        (misfetch[h]),
        .misfetch_pc_o     (mf_pc[h]),
        .misfetch_ghr_o    (mf_ghr[h]),
        .misfetch_ras_ptr_o(mf_ras_ptr[h])
    );

    idscp_fe_ras #(
        .Cfg(Cfg)
    ) u_ras (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .cg_en_i    (fe_cg_en[h]),
        .test_en_i  (test_en_i),
        .push_i     (ras_push[h]),
        .push_data_i(ret_addr),
        .pop_i      (ras_pop[h]),
        .set_i      (ras_set[h]),
        .set_ptr_i  (ras_set_ptr[h]),
        .wr_i       (ras_wr[h]),
        .wr_idx_i   (u2_q.ras_idx),
        .wr_data_i  (u2_q.ret_addr),
        .top_o      (ras_top[h]),
        .ptr_o      (ras_ptr[h])
    );
  end

  // Return-stack control. Priority: W redirect (keeps the pointer), X repair, misfetch refetch,
  // miss replay, then the F1 prediction of a live fetch.
  always_comb begin
    for (int unsigned h = 0; h < NumHarts; h++) begin
      logic f1_here;
      f1_here        = f1_live && (f1_sel == SelW'(h));
      ras_set[h]     = redir_w[h] || repair[h] || misfetch[h] || miss[h];
      ras_set_ptr[h] = ras_ptr[h];
      if (redir_w[h]) begin
        ras_set_ptr[h] = ras_ptr[h];
      end else if (repair[h]) begin
        ras_set_ptr[h] = update_i.ras_ptr[RasW-1:0];
        if (update_i.kind == CF_CALL) begin
          ras_set_ptr[h] = update_i.ras_ptr[RasW-1:0] + 1'b1;
        end else if (update_i.kind == CF_RET) begin
          ras_set_ptr[h] = update_i.ras_ptr[RasW-1:0] - 1'b1;
        end
      end else if (misfetch[h]) begin
        ras_set_ptr[h] = mf_ras_ptr[h][RasW-1:0];
      end else if (miss[h]) begin
        ras_set_ptr[h] = f2_q.fetch.pred.ras_ptr[RasW-1:0];
      end
      ras_push[h] = f1_here && f1_push && !ras_set[h] && !redir_x[h];
      ras_pop[h]  = f1_here && f1_pop && !ras_set[h] && !redir_x[h];
      ras_wr[h]   = u2_q.ras_wr && (u2_q.hart_idx == hart_idx_t'(h));
    end
  end

  // ------------------------------------------------------------------ PC and hart state
  always_comb begin
    for (int unsigned h = 0; h < NumHarts; h++) begin
      logic f1_here;
      f1_here     = f1_live && (f1_sel == SelW'(h));
      pc_d[h]     = pc_q[h];
      wait_d[h]   = wait_q[h];
      stop_d[h]   = stop_q[h];
      nopred_d[h] = nopred_q[h];
      if (redir_w[h]) begin
        pc_d[h] = redirect_w_i.pc;
      end else if (redir_x[h]) begin
        pc_d[h] = redirect_x_i.pc;
      end else if (misfetch[h]) begin
        pc_d[h] = mf_pc[h];
      end else if (miss[h]) begin
        pc_d[h] = f2_q.fetch.pc;
      end else if (f1_here) begin
        pc_d[h] = next_pc;
      end
      // Refill wait: set by a miss, left on refill_done or any redirect.
      if (flush[h]) begin
        wait_d[h] = 1'b0;
      end else if (miss[h]) begin
        wait_d[h] = 1'b1;
      end else if (ic_refill_done_i[h]) begin
        wait_d[h] = 1'b0;
      end
      // Stop after a fault block until a redirect.
      if (kill[h]) begin
        stop_d[h] = 1'b0;
      end else if (f1_here && (sel_src == FETCH_FAULT)) begin
        stop_d[h] = 1'b1;
      end
      // No prediction for the first fetch after a misfetch refetch.
      if (misfetch[h]) begin
        nopred_d[h] = 1'b1;
      end else if (redir_w[h] || redir_x[h] || f1_here) begin
        nopred_d[h] = 1'b0;
      end
    end
  end

  // History. Priority as for the return stack.
  always_comb begin
    for (int unsigned h = 0; h < NumHarts; h++) begin
      ghr_d[h] = ghr_q[h];
      if (redir_w[h]) begin
        ghr_d[h] = ghr_q[h];
      end else if (repair[h]) begin
        ghr_d[h] = {update_i.ghr[GhrW-2:0], update_i.taken};
      end else if (misfetch[h]) begin
        ghr_d[h] = mf_ghr[h];
      end else if (miss[h]) begin
        ghr_d[h] = f2_q.fetch.pred.ghr;
      end else if (f1_live && (f1_sel == SelW'(h)) && !redir_x[h]) begin
        ghr_d[h] = f1_ghr_next;
      end
    end
  end

  for (genvar h = 0; h < NumHarts; h++) begin : g_state
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pc_q[h]  <= '0;
        ghr_q[h] <= '0;
      end else begin
        pc_q[h]  <= pc_d[h];
        ghr_q[h] <= ghr_d[h];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q   <= '0;
      stop_q   <= '0;
      nopred_q <= '0;
    end else begin
      wait_q   <= wait_d;
      stop_q   <= stop_d;
      nopred_q <= nopred_d;
    end
  end

  // ------------------------------------------------------------------ predictor update pipeline
  // Stage 1 registers update_i (or the BTB removal requested by a misfetch refetch); stage 2
  // holds the end address of the instruction, the gshare index and the return address, and
  // drives the BTB, gshare and return-stack writes.

  always_comb begin
    mf_first = '0;
    for (int unsigned h = 0; h < NumHarts; h++) begin
      if (misfetch[h] && (mf_first == '0)) begin
        mf_first[h] = 1'b1;
      end
    end
  end

  always_comb begin
    u1_d = '0;
    if (update_i.valid) begin
      u1_d.valid      = 1'b1;
      u1_d.hart_idx   = hart_idx_t'(update_i.hart - 1'b1);
      u1_d.pc         = update_i.pc;
      u1_d.compressed = update_i.compressed;
      u1_d.kind       = update_i.kind;
      u1_d.taken      = update_i.taken;
      u1_d.target     = update_i.target;
      u1_d.mispredict = update_i.mispredict;
      u1_d.ghr        = update_i.ghr;
      u1_d.ras_ptr    = update_i.ras_ptr;
    end else begin
      // Remove the aliasing BTB entry of the lowest misfetching hart (others refetch without
      // prediction and retry the removal on their next misfetch).
      for (int unsigned h = 0; h < NumHarts; h++) begin
        if (mf_first[h]) begin
          u1_d.valid      = 1'b1;
          u1_d.hart_idx   = hart_idx_t'(h);
          u1_d.pc         = {mf_pc[h][AddrW-1:BlockOffW], LastHw, 1'b0};
          u1_d.compressed = 1'b1;
          u1_d.kind       = CF_NONE;
          u1_d.mispredict = 1'b1;
        end
      end
    end
  end

  always_comb begin
    // End of the instruction in halfwords: its last halfword's address bits [31:1].
    logic [AddrW-2:0] end_hw_addr;
    end_hw_addr     = u1_q.pc[AddrW-1:1] + {30'd0, !u1_q.compressed};
    u2_d            = '0;
    u2_d.valid      = u1_q.valid;
    u2_d.hart_idx   = u1_q.hart_idx;
    u2_d.end_block  = end_hw_addr[AddrW-2:BlockOffW-1];
    u2_d.end_off    = end_hw_addr[BlockOffW-2:0];
    u2_d.kind       = u1_q.kind;
    u2_d.taken      = u1_q.taken;
    u2_d.mispredict = u1_q.mispredict;
    u2_d.target     = u1_q.target;
    u2_d.gs_idx     = end_hw_addr[BlockOffW-1+:GsIdxW] ^ u1_q.ghr[GsIdxW-1:0];
    u2_d.ras_wr     = u1_q.valid && u1_q.mispredict && (u1_q.kind == CF_CALL);
    u2_d.ras_idx    = u1_q.ras_ptr[RasW-1:0] + 1'b1;
    u2_d.ret_addr   = u1_q.pc + (u1_q.compressed ? 32'd2 : 32'd4);
  end

  assign u2_btb_alloc = u2_q.valid && u2_q.taken && (u2_q.kind != CF_NONE);
  assign u2_btb_inval = u2_q.valid && u2_q.mispredict && (u2_q.kind == CF_NONE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      u1_q <= '0;
      u2_q <= '0;
    end else begin
      u1_q <= u1_d;
      u2_q <= u2_d;
    end
  end

  // ------------------------------------------------------------------ performance monitors
  // An I-cache access is a lookup answered in F2 for a live fetch (fault blocks do not look the
  // cache up); a miss of it makes the hart wait for the refill.
  if (Cfg.zihpm) begin : g_hpm
    fe_hpm_t [NumHarts-1:0] hpm_d;
    fe_hpm_t [NumHarts-1:0] hpm_q;
    logic [NumHarts-1:0] access_d;

    always_comb begin
      for (int unsigned h = 0; h < NumHarts; h++) begin
        hpm_d[h].ic_access = f2_live && !f2_q.fault && (f2_q.fetch.hart_idx == hart_idx_t'(h));
        hpm_d[h].ic_miss = miss[h];
        hpm_d[h].fb_empty = fetch_en_i[h] && !insn_valid_o[h];
        access_d[h] = hpm_d[h].ic_access;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hpm_q <= '0;
      end else begin
        hpm_q <= hpm_d;
      end
    end

    assign hpm_o = hpm_q;
    for (genvar h = 0; h < NumHarts; h++) begin : g_assert
      `IDSCP_ASSERT(a_hpm_miss_is_access, hpm_q[h].ic_miss |-> hpm_q[h].ic_access, clk_i, rst_ni)
    end
    // One F2 lookup per cycle: at most one hart's access.
    `IDSCP_ASSERT_ONEHOT0(a_hpm_one_access, access_d, clk_i, rst_ni)
  end else begin : g_no_hpm
    assign hpm_o = '0;
  end

  // ------------------------------------------------------------------ quiesce status
  always_comb begin
    for (int unsigned h = 0; h < NumHarts; h++) begin
      idle_o[h] = !(f2_q.valid && (f2_q.fetch.hart_idx == hart_idx_t'(h))) && !itcm_busy[h];
    end
  end

  logic unused_gnt;  // the grant index selects; the one-hot grant is only checked
  assign unused_gnt = ^{f1_gnt, unused_itcm_turn_idx, unused_ic_turn_idx};

  // ------------------------------------------------------------------ assertions
  `IDSCP_ASSERT_ONEHOT0(PopOneHot0, insn_pop_i, clk_i, rst_ni)
  `IDSCP_ASSERT(PopOnlyValid, (insn_pop_i & ~insn_valid_o) == '0, clk_i, rst_ni)
  `IDSCP_ASSERT(IcReqOnlyReady, ic_req_valid_o |-> ic_req_ready_i, clk_i, rst_ni)
  `IDSCP_ASSERT(IcRspInStep, ic_rsp_valid_i == (f2_q.valid && !f2_q.fault), clk_i, rst_ni)
  `IDSCP_ASSERT(GrantMatchesSel, f1_fire |-> f1_gnt[f1_sel], clk_i, rst_ni)
  `IDSCP_ASSERT_ONEHOT0(ItcmTurnOneHot0, itcm_turn_q, clk_i, rst_ni)
  `IDSCP_ASSERT_ONEHOT0(IcTurnOneHot0, ic_turn_q, clk_i, rst_ni)
  // While a port's turn is held only its hart is selected for that port.
  `IDSCP_ASSERT(ItcmTurnKept,
                ((itcm_turn_q != '0) && (itcm_take != '0)) |-> ((itcm_take & ~itcm_turn_q) == '0),
                clk_i, rst_ni)
  `IDSCP_ASSERT(IcTurnKept,
                ((ic_turn_q != '0) && (ic_take != '0)) |-> ((ic_take & ~ic_turn_q) == '0), clk_i,
                rst_ni)
  `IDSCP_ASSERT(
      OneWriterPerHart,
      !(f2_live && f2_hit && itcm_rsp_valid && (f2_q.fetch.hart_idx == itcm_rsp_fetch.hart_idx)),
      clk_i, rst_ni)
  `IDSCP_ASSERT(
      UpdateHartLegal,
      update_i.valid |-> ((update_i.hart != '0) && (update_i.hart <= hart_id_t'(NumHarts))), clk_i,
      rst_ni)
  `IDSCP_ASSERT_KNOWN(InsnValidKnown, insn_valid_o, clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(IcReqValidKnown, ic_req_valid_o, clk_i, rst_ni)
  `IDSCP_ASSERT_IMPLY(IcReqKnown, ic_req_valid_o, !$isunknown(ic_req_o), clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(IdleKnown, idle_o, clk_i, rst_ni)

endmodule
