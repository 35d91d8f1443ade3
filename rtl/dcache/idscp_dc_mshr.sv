// idscp_dc_mshr: miss status holding registers with their line fill buffers, and the fill port.
// Function: Cfg.mshrs entries, each tracking one line refill (4-beat wrapping burst, critical
// doubleword first) and holding the received beats, already SECDED-encoded; the entry's index is
// its fill tag (the memory port's tag), so Cfg.mshrs is at most 2**MemTagW. Fill requests leave
// in allocation order, from the cycle after the allocation; beats of different fills may arrive
// interleaved, one per cycle. Loads look up the fill buffers in M (hit when their doubleword has
// arrived or arrives in that cycle); the W stage matches a miss against the entries (secondary
// miss) or allocates a free one; the prefetch target of a load (line + 1 or + 5) is matched in M
// and W for the prefetcher. Each arriving beat is broadcast to the parked slots (early restart).
// At its last beat an entry frees: a clean line moves into the line-write register
// (idscp_dc_lwr), which writes it into the arrays and serves the lookups until the cache does;
// while that register is occupied the line waits in its entry (complete, still serving hits) and
// moves at the first cycle the register takes a line. A line with a poisoned or error beat, or
// one made stale by a store acknowledge (registered event) or an invalidate-all while it was
// outstanding or waiting, frees without a write. Stale entries take no new hits, secondary misses
// or next-line matches.
// Latency: fill request the cycle after allocation at the earliest; fill-buffer hit data in M;
// entry free at the end of its last beat's cycle when the line-write register takes the line.
// Clock gating (Cfg.clock_gating): each entry's fill buffer is clocked through a clock gate open
// while the entry is valid and its line not complete (fb_cg_en, from flops), or by test_en_i.
`include "idscp_assert.svh"

module idscp_dc_mshr #(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain,
    localparam int unsigned N = Cfg.num_cmp_harts,
    localparam int unsigned MshrIdxW = (Cfg.mshrs > 1) ? $clog2(Cfg.mshrs) : 1
) (
    // Clock and reset; scan-test enable of the fill buffers' clock gates (Cfg.clock_gating)
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    input  logic                                                   test_en_i,
    // M: fill-buffer lookup
    input  idscp_dc_pkg::line_addr_t                               m_line_i,
    input  idscp_dc_pkg::dword_sel_t                               m_dword_i,
    output logic                                                   m_fb_hit_o,
    output logic                                                   m_fb_bad_o,
    output idscp_pkg::dword_t                                      m_fb_data_o,
    output logic                                                   m_line_match_o,
    // M and W: next-line match for the prefetcher
    input  idscp_dc_pkg::line_addr_t                               m_next_line_i,
    output logic                                                   m_next_match_o,
    input  idscp_dc_pkg::line_addr_t                               w_next_line_i,
    output logic                                                   w_next_match_o,
    // W: secondary-miss match and allocation
    input  idscp_dc_pkg::line_addr_t                               w_line_i,
    input  idscp_dc_pkg::dword_sel_t                               w_dword_i,
    output logic                                                   w_match_o,
    output logic                     [               MshrIdxW-1:0] w_match_idx_o,
    output logic                                                   w_beat_ready_o,
    output logic                                                   w_beat_next_o,
    output logic                                                   free_o,
    output logic                     [               MshrIdxW-1:0] free_idx_o,
    output logic                     [                      N-1:0] far_ok_o,
    input  logic                                                   alloc_i,
    input  idscp_dc_pkg::line_addr_t                               alloc_line_i,
    input  idscp_dc_pkg::dword_sel_t                               alloc_dword_i,
    input  idscp_pkg::hart_id_t                                    alloc_hart_i,
    input  idscp_pkg::epoch_t                                      alloc_epoch_i,
    // Fill port into the AXI manager
    output logic                                                   fill_req_valid_o,
    input  logic                                                   fill_req_ready_i,
    output idscp_pkg::mem_req_t                                    fill_req_o,
    input  logic                                                   fill_rsp_valid_i,
    input  idscp_pkg::mem_rsp_t                                    fill_rsp_i,
    // Beat broadcast to the parked slots; abort: every beat not yet received is bad
    output logic                                                   beat_valid_o,
    output logic                     [               MshrIdxW-1:0] beat_mshr_o,
    output idscp_dc_pkg::dword_sel_t                               beat_dword_o,
    output idscp_pkg::dword_t                                      beat_data_o,
    output logic                                                   beat_bad_o,
    output logic                                                   beat_abort_o,
    // Line write into the cache arrays
    output logic                                                   wr_valid_o,
    output idscp_dc_pkg::line_addr_t                               wr_line_o,
    output logic                     [idscp_dc_pkg::LineCodeW-1:0] wr_data_o,
    input  logic                                                   wr_gnt_i,
    // Stale marking: store acknowledge of a line, invalidate-all
    input  logic                                                   stale_valid_i,
    input  idscp_dc_pkg::line_addr_t                               stale_line_i,
    input  logic                                                   inv_all_i,
    // Stale marking of a line pushed into the eviction buffer (Cfg.wb_dcache)
    input  logic                                                   wb_stale_valid_i,
    input  idscp_dc_pkg::line_addr_t                               wb_stale_line_i,
    // Poisoned or error fill beat (error event)
    output logic                                                   poison_o,
    output idscp_pkg::addr_t                                       poison_addr_o,
    output idscp_pkg::hart_id_t                                    poison_hart_o
);

  import idscp_pkg::*;
  import idscp_dc_pkg::*;

  `IDSCP_STATIC_ASSERT(g_cfg_check, idscp_cfg_pkg::cfg_check(Cfg), "idscp_dc_mshr: bad Cfg")
  `IDSCP_STATIC_ASSERT(g_tag_check, Cfg.mshrs <= (1 << MemTagW),
                       "idscp_dc_mshr: every MSHR needs its own fill tag")

  localparam int unsigned M = Cfg.mshrs;
  localparam int unsigned DwordCodeW = 2 * CodeW;

  // ---------------------------------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------------------------------
  logic [M-1:0] valid_q;
  logic [M-1:0] done_q;  // complete clean line waiting for the line-write register
  logic [M-1:0] bad_q;  // a beat was poisoned or in error
  logic [M-1:0] stale_q;
  logic [M-1:0] sent_q;
  line_addr_t line_q[M];
  hart_id_t hart_q[M];
  epoch_t epoch_q[M];
  dword_sel_t crit_q[M];
  dword_sel_t cnt_q[M];  // beats received so far (mod 4)
  logic [DwordsPerLine-1:0] beat_valid_q[M];
  logic [DwordsPerLine-1:0] beat_bad_q[M];
  logic [LineCodeW-1:0] code_q[M];
  logic [M-1:0] fb_cg_en;  // clock enable of each entry's fill buffer

  // ---------------------------------------------------------------------------------------------
  // Fill response: entry (its tag) and doubleword
  // ---------------------------------------------------------------------------------------------
  logic [MshrIdxW-1:0] rsp_idx;
  dword_sel_t rsp_dword;
  logic rsp_bad;
  logic rsp_last;
  logic [DwordCodeW-1:0] rsp_code;
  logic [M-1:0] rsp_at;  // the entry receiving the beat of this cycle

  assign rsp_idx   = MshrIdxW'(fill_rsp_i.tag);
  assign rsp_dword = crit_q[rsp_idx] + cnt_q[rsp_idx];
  assign rsp_bad   = fill_rsp_i.poison || fill_rsp_i.error;
  assign rsp_last  = fill_rsp_valid_i && fill_rsp_i.last;

  for (genvar i = 0; i < M; i++) begin : g_rsp_at
    assign rsp_at[i] = fill_rsp_valid_i && (rsp_idx == MshrIdxW'(i));
  end

  idscp_secded_39_32_enc u_enc_lo (
      .data_i(fill_rsp_i.rdata[31:0]),
      .code_o(rsp_code[CodeW-1:0])
  );
  idscp_secded_39_32_enc u_enc_hi (
      .data_i(fill_rsp_i.rdata[63:32]),
      .code_o(rsp_code[DwordCodeW-1:CodeW])
  );

  // ---------------------------------------------------------------------------------------------
  // Line-write register and the move of a complete line into it
  // ---------------------------------------------------------------------------------------------
  // An entry with its line complete (waiting, or its last beat arriving now) frees in this cycle:
  // without a write when the line is bad or stale (a stale marking or invalidate-all of this
  // cycle included: such a line was not handed to the write stage), else when it moves into the
  // line-write register. Waiting lines move first, the lowest index first; a last beat arriving
  // while the register cannot take a line, or behind a waiting line, leaves its line waiting.
  logic [M-1:0] stale_hit;
  logic [M-1:0] fin;  // line complete: waiting, or the last beat arrives in this cycle
  logic [M-1:0] drop;  // complete line not to be written: frees now
  logic [M-1:0] keep;  // complete clean line: moves into the line-write register
  logic [M-1:0] waiting;
  logic [M-1:0] moved;
  logic [M-1:0] free_here;
  logic [MshrIdxW-1:0] wait_idx;
  logic [MshrIdxW-1:0] mv_idx;
  logic mv_rsp;  // the line moving is the one whose last beat arrives now
  logic mv_valid;
  logic lwr_take;
  logic [LineCodeW-1:0] mv_data;

  for (genvar i = 0; i < M; i++) begin : g_move
    assign stale_hit[i] = valid_q[i] && ((stale_valid_i && (line_q[i] == stale_line_i))
                          || (Cfg.wb_dcache && wb_stale_valid_i && (line_q[i] == wb_stale_line_i)));
    assign fin[i] = valid_q[i] && (done_q[i] || (rsp_at[i] && fill_rsp_i.last));
    assign drop[i] = fin[i] && (bad_q[i] || (rsp_at[i] && rsp_bad) || stale_q[i] || stale_hit[i]
                                || inv_all_i);
    assign keep[i] = fin[i] && !drop[i];
    assign waiting[i] = keep[i] && done_q[i];
    assign moved[i] = mv_valid && (mv_idx == MshrIdxW'(i));
    assign free_here[i] = drop[i] || moved[i];
  end

  always_comb begin
    wait_idx = '0;
    for (int i = M - 1; i >= 0; i--) begin
      if (waiting[i]) begin
        wait_idx = MshrIdxW'(i);
      end
    end
  end

  assign mv_rsp   = (waiting == '0);
  assign mv_idx   = mv_rsp ? rsp_idx : wait_idx;
  assign mv_valid = lwr_take && (mv_rsp ? (rsp_last && keep[rsp_idx]) : 1'b1);

  // The arriving last beat is merged into its entry's encoded line on the way.
  always_comb begin
    mv_data = code_q[mv_idx];
    if (mv_rsp) begin
      mv_data[2*rsp_dword*CodeW+:DwordCodeW] = rsp_code;
    end
  end

  logic   lwr_m_hit;
  dword_t lwr_m_data;
  logic   lwr_w_match;
  logic   lwr_m_next;
  logic   lwr_w_next;

  idscp_dc_lwr #(
      .Cfg(Cfg)
  ) u_lwr (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .load_i          (mv_valid),
      .load_line_i     (line_q[mv_idx]),
      .load_data_i     (mv_data),
      .take_o          (lwr_take),
      .wr_valid_o      (wr_valid_o),
      .wr_line_o       (wr_line_o),
      .wr_data_o       (wr_data_o),
      .wr_gnt_i        (wr_gnt_i),
      .stale_valid_i   (stale_valid_i),
      .stale_line_i    (stale_line_i),
      .inv_all_i       (inv_all_i),
      .wb_stale_valid_i(wb_stale_valid_i),
      .wb_stale_line_i (wb_stale_line_i),
      .m_line_i        (m_line_i),
      .m_dword_i       (m_dword_i),
      .m_hit_o         (lwr_m_hit),
      .m_data_o        (lwr_m_data),
      .w_line_i        (w_line_i),
      .w_match_o       (lwr_w_match),
      .m_next_line_i   (m_next_line_i),
      .m_next_match_o  (lwr_m_next),
      .w_next_line_i   (w_next_line_i),
      .w_next_match_o  (lwr_w_next)
  );

  // ---------------------------------------------------------------------------------------------
  // Lookups: the entries and the line-write register (a line is in one of them at most)
  // ---------------------------------------------------------------------------------------------
  logic [M-1:0] m_match;
  logic [M-1:0] w_match;
  logic [M-1:0] m_next_match;
  logic [M-1:0] w_next_match;

  for (genvar i = 0; i < M; i++) begin : g_match
    assign m_next_match[i] = valid_q[i] && !stale_q[i] && (line_q[i] == m_next_line_i);
    assign w_next_match[i] = valid_q[i] && !stale_q[i] && (line_q[i] == w_next_line_i);
    assign m_match[i] = valid_q[i] && !stale_q[i] && (line_q[i] == m_line_i);
    assign w_match[i] = valid_q[i] && !stale_q[i] && (line_q[i] == w_line_i);
  end

  assign m_next_match_o = (|m_next_match) || lwr_m_next;
  // The looked-up line is in flight: in an entry or in the line-write register.
  assign m_line_match_o = (|m_match) || lwr_m_hit;
  assign w_next_match_o = (|w_next_match) || lwr_w_next;

  always_comb begin
    m_fb_hit_o  = lwr_m_hit;
    m_fb_bad_o  = 1'b0;
    m_fb_data_o = lwr_m_data;
    for (int unsigned i = 0; i < M; i++) begin
      if (m_match[i] && beat_valid_q[i][m_dword_i]) begin
        m_fb_hit_o  = 1'b1;
        m_fb_bad_o  = beat_bad_q[i][m_dword_i];
        m_fb_data_o = {code_q[i][(2*m_dword_i+1)*CodeW+:32], code_q[i][2*m_dword_i*CodeW+:32]};
      end else if (m_match[i] && rsp_at[i] && (rsp_dword == m_dword_i)) begin
        // The beat arriving in this cycle (from the manager's response register) serves the
        // lookup as if it were already in the fill buffer.
        m_fb_hit_o  = 1'b1;
        m_fb_bad_o  = rsp_bad;
        m_fb_data_o = fill_rsp_i.rdata;
      end
    end
  end

  // A line in the line-write register is complete: the miss replays. w_beat_next_o: the W
  // doubleword is the next beat the matched entry receives (from flops, so that the W stage needs
  // only the response's tag to complete a load with the beat arriving in its cycle).
  always_comb begin
    w_match_o = lwr_w_match;
    w_match_idx_o = '0;
    w_beat_ready_o = lwr_w_match;
    w_beat_next_o = 1'b0;
    for (int unsigned i = 0; i < M; i++) begin
      if (w_match[i]) begin
        w_match_o = 1'b1;
        w_match_idx_o = MshrIdxW'(i);
        w_beat_ready_o = beat_valid_q[i][w_dword_i] || done_q[i];
        w_beat_next_o = (dword_sel_t'(crit_q[i] + cnt_q[i]) == w_dword_i);
      end
    end
  end

  // Free entries: the lowest free index, preferring an entry whose fills could not have left its
  // AXI ID blocked for the allocating hart. The entry's index is its fill tag, so a fill of hart h
  // in epoch e through entry i has the AXI ID {D-cache, h, e, i}. When such a fill received an
  // error beat, the error may have been a response time-out: the AXI manager then keeps that ID
  // blocked until the late response or the retire command, and a new fill with it would wait at
  // the fill port and hold every later fill behind it. For each entry and hart, susp_q marks that
  // the hart's last fill through the entry with an error beat was in epoch susp_ep_q, kept per
  // hart so that fills of other harts through the entry in between do not hide it; a good beat
  // of a later fill of the same entry, hart and epoch clears it (the manager answered that ID).
  // A suspect entry of the allocating hart and epoch is taken only when no other entry is free.
  // The terms come from flops (the W request or the pending prefetch's hart, the run controller's
  // epoch and the entries' registers).
  localparam int unsigned HIdxW = (N > 1) ? $clog2(N) : 1;
  logic   [       M-1:0]        free_entry;
  logic   [       M-1:0]        id_suspect;
  logic                         clean_free;
  logic   [MshrIdxW-1:0]        clean_idx;
  logic   [MshrIdxW-1:0]        any_idx;
  logic   [       M-1:0][N-1:0] susp_q;
  epoch_t [       M-1:0][N-1:0] susp_ep_q;
  logic   [   HIdxW-1:0]        alloc_hidx;

  assign alloc_hidx = HIdxW'(alloc_hart_i - hart_id_t'(1));

  for (genvar i = 0; i < M; i++) begin : g_free
    assign free_entry[i] = !valid_q[i];
    assign id_suspect[i] = susp_q[i][alloc_hidx] && (susp_ep_q[i][alloc_hidx] == alloc_epoch_i);
  end

  always_comb begin
    free_o = 1'b0;
    any_idx = '0;
    clean_free = 1'b0;
    clean_idx = '0;
    for (int i = M - 1; i >= 0; i--) begin
      if (free_entry[i]) begin
        free_o  = 1'b1;
        any_idx = MshrIdxW'(i);
      end
      if (free_entry[i] && !id_suspect[i]) begin
        clean_free = 1'b1;
        clean_idx  = MshrIdxW'(i);
      end
    end
  end

  assign free_idx_o = clean_free ? clean_idx : any_idx;

  // Far prefetches of hart h: a free entry and no entry in use by another hart (a single stream
  // may use every entry; several streams share them one line ahead each).
  for (genvar h = 0; h < N; h++) begin : g_far_ok
    logic [M-1:0] other;
    for (genvar i = 0; i < M; i++) begin : g_other
      assign other[i] = valid_q[i] && (hart_q[i] != hart_id_t'(h + 1));
    end
    assign far_ok_o[h] = free_o && (other == '0);
  end

  // ---------------------------------------------------------------------------------------------
  // Fill requests in allocation order, from the cycle after the allocation
  // ---------------------------------------------------------------------------------------------
  logic                rq_valid;
  logic [MshrIdxW-1:0] rq_idx;
  logic                rq_in_ready;
  logic                rq_fire;

  idscp_fifo #(
      .Width(MshrIdxW),
      .Depth(M)
  ) u_req_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (alloc_i),
      .in_ready_o (rq_in_ready),
      .in_data_i  (free_idx_o),
      .out_valid_o(rq_valid),
      .out_ready_i(rq_fire),
      .out_data_o (rq_idx),
      .count_o    ()
  );

  // Valid and payload from flops (the FIFO and the entry); the entry's index is its tag.
  assign fill_req_valid_o = rq_valid;
  assign rq_fire = fill_req_valid_o && fill_req_ready_i;

  always_comb begin
    fill_req_o = '0;
    fill_req_o.src = MEM_SRC_DC;
    fill_req_o.hart = hart_q[rq_idx];
    fill_req_o.epoch = epoch_q[rq_idx];
    fill_req_o.tag = MemTagW'(rq_idx);
    fill_req_o.addr = {line_q[rq_idx], crit_q[rq_idx], 3'b000};
    fill_req_o.write = 1'b0;
    fill_req_o.burst = 1'b1;
    fill_req_o.size = 2'd3;
    fill_req_o.privileged = 1'b1;
    fill_req_o.instr = 1'b0;
  end

  // ---------------------------------------------------------------------------------------------
  // Beat broadcast and poison event
  // ---------------------------------------------------------------------------------------------
  logic rsp_expected;
  assign rsp_expected = valid_q[rsp_idx] && sent_q[rsp_idx] && !done_q[rsp_idx]
                        && !fill_rsp_i.write;

  assign beat_valid_o = fill_rsp_valid_i;
  assign beat_mshr_o = rsp_idx;
  assign beat_dword_o = rsp_dword;
  assign beat_data_o = fill_rsp_i.rdata;
  assign beat_bad_o = rsp_bad;
  assign beat_abort_o = rsp_last && (cnt_q[rsp_idx] != 2'd3);

  assign poison_o = fill_rsp_valid_i && rsp_bad && !bad_q[rsp_idx];
  assign poison_addr_o = {line_q[rsp_idx], rsp_dword, 3'b000};
  assign poison_hart_o = hart_q[rsp_idx];

  // ---------------------------------------------------------------------------------------------
  // Entry registers
  // ---------------------------------------------------------------------------------------------
  for (genvar i = 0; i < M; i++) begin : g_entry
    logic alloc_here;
    logic rsp_here;

    assign alloc_here = alloc_i && (free_idx_o == MshrIdxW'(i));
    assign rsp_here   = rsp_at[i];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[i] <= 1'b0;
        done_q[i] <= 1'b0;
        bad_q[i] <= 1'b0;
        stale_q[i] <= 1'b0;
        sent_q[i] <= 1'b0;
        cnt_q[i] <= '0;
        beat_valid_q[i] <= '0;
        beat_bad_q[i] <= '0;
      end else begin
        if (alloc_here) begin
          valid_q[i] <= 1'b1;
          done_q[i] <= 1'b0;
          bad_q[i] <= 1'b0;
          stale_q[i] <= 1'b0;
          sent_q[i] <= 1'b0;
          cnt_q[i] <= '0;
          beat_valid_q[i] <= '0;
          beat_bad_q[i] <= '0;
        end else begin
          if (free_here[i]) begin
            valid_q[i] <= 1'b0;
            done_q[i]  <= 1'b0;
          end else if (keep[i]) begin
            done_q[i] <= 1'b1;
          end
          if (rq_fire && (rq_idx == MshrIdxW'(i))) begin
            sent_q[i] <= 1'b1;
          end
          if (stale_hit[i] || (inv_all_i && valid_q[i])) begin
            stale_q[i] <= 1'b1;
          end
          if (rsp_here) begin
            cnt_q[i] <= cnt_q[i] + 1'b1;
            beat_valid_q[i][rsp_dword] <= 1'b1;
            beat_bad_q[i][rsp_dword] <= rsp_bad;
            if (rsp_bad) begin
              bad_q[i] <= 1'b1;
            end
          end
        end
      end
    end

    // Suspect IDs of the entry, per hart (section Free entries above).
    logic [HIdxW-1:0] rsp_hidx;
    assign rsp_hidx = HIdxW'(hart_q[i] - hart_id_t'(1));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        susp_q[i] <= '0;
      end else if (rsp_here) begin
        if (rsp_bad) begin
          susp_q[i][rsp_hidx] <= 1'b1;
        end else if (susp_ep_q[i][rsp_hidx] == epoch_q[i]) begin
          susp_q[i][rsp_hidx] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (rsp_here && rsp_bad) begin
        susp_ep_q[i][rsp_hidx] <= epoch_q[i];
      end
    end

    always_ff @(posedge clk_i) begin
      if (alloc_here) begin
        line_q[i]  <= alloc_line_i;
        hart_q[i]  <= alloc_hart_i;
        epoch_q[i] <= alloc_epoch_i;
        crit_q[i]  <= alloc_dword_i;
      end
    end

    // Fill buffer: gated while the entry is free or holds a complete line. A beat arrives only
    // for a valid entry that has sent its request and is not complete (a_rsp_owner), so the
    // buffer's next state equals its present state while the gate is closed.
    logic clk_fb;
    logic [LineCodeW-1:0] fb_code_q;

    if (Cfg.clock_gating) begin : g_cg
      assign fb_cg_en[i] = valid_q[i] && !done_q[i];

      idscp_clock_gate u_cg (
          .clk_i    (clk_i),
          .en_i     (fb_cg_en[i]),
          .test_en_i(test_en_i),
          .clk_o    (clk_fb)
      );

      `IDSCP_ASSERT(a_fb_gate_complete, !fb_cg_en[i] |-> !rsp_here, clk_i, rst_ni)
      `IDSCP_COVER(c_fb_gate_wake, !fb_cg_en[i] ##1 fb_cg_en[i], clk_i, rst_ni)
    end else begin : g_no_cg
      assign fb_cg_en[i] = 1'b1;
      assign clk_fb      = clk_i;
    end

    always_ff @(posedge clk_fb) begin
      if (rsp_here) begin
        fb_code_q[2*rsp_dword*CodeW+:DwordCodeW] <= rsp_code;
      end
    end

    assign code_q[i] = fb_code_q;
  end

  if (!Cfg.clock_gating) begin : g_no_cg_test_en
    logic unused_test_en;
    assign unused_test_en = ^{test_en_i, fb_cg_en};
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  `IDSCP_ASSERT(a_alloc_free, alloc_i |-> (free_o && rq_in_ready), clk_i, rst_ni)
  `IDSCP_ASSERT_ONEHOT0(a_w_match_onehot, {w_match, lwr_w_match}, clk_i, rst_ni)
  `IDSCP_ASSERT_ONEHOT0(a_m_match_onehot, {m_match, lwr_m_hit}, clk_i, rst_ni)
  `IDSCP_ASSERT_ONEHOT0(a_w_next_onehot, {w_next_match, lwr_w_next}, clk_i, rst_ni)
  `IDSCP_ASSERT(a_rsp_owner, fill_rsp_valid_i |-> rsp_expected, clk_i, rst_ni)
  `IDSCP_ASSERT(a_rsp_src, fill_rsp_valid_i |-> (fill_rsp_i.src == MEM_SRC_DC), clk_i, rst_ni)
  `IDSCP_ASSERT(a_last_beat, (fill_rsp_valid_i && (cnt_q[rsp_idx] == 2'd3)) |-> fill_rsp_i.last,
                clk_i, rst_ni)
  `IDSCP_ASSERT_HANDSHAKE(a_fill_req_hs, fill_req_valid_o, fill_req_ready_i, fill_req_o, clk_i,
                          rst_ni)
  `IDSCP_ASSERT(a_rsp_tag, fill_rsp_valid_i |-> (32'(fill_rsp_i.tag) < M), clk_i, rst_ni)
  // A waiting line moves before any arriving one; a line is never both waiting and receiving.
  `IDSCP_ASSERT(a_wait_no_beat, (rsp_at & done_q) == '0, clk_i, rst_ni)
  `IDSCP_ASSERT(a_wait_clean, (done_q & (bad_q | stale_q)) == '0, clk_i, rst_ni)

endmodule
