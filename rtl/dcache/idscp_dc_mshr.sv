// idscp_dc_mshr: miss status holding registers with their line fill buffers.
// Function: Cfg.mshrs entries, each tracking one line refill (4-beat wrapping burst, critical
// doubleword first) and holding the received beats, already SECDED-encoded. Fill requests leave in
// allocation order, each with a free fill tag (the memory port's tag; at most 2**MemTagW fills in
// flight, so more entries than tags can hold allocated or completed lines) and at most one per
// four cycles (a burst's beats on the read data channel). Loads look up the fill buffers in M (hit
// when their doubleword has arrived or arrives in that cycle); the W stage matches a miss against
// the entries (secondary miss) or allocates a free one; the prefetch target of a load (line + 1 or
// + 3) is matched in M and W for the prefetcher. Each arriving beat is broadcast to the parked
// slots (early restart). A complete, clean line is handed to the array's write stage (wr_valid_o
// until wr_gnt_i); the entry stays valid, serving hits and matches, until the line is visible to
// lookups (two cycles after the grant), then frees. A line with a poisoned or error beat, or one
// made stale by a store acknowledge (registered event) or an invalidate-all while it was
// outstanding, is not written. Stale entries take no new hits, secondary misses or next-line
// matches; a line already handed to the write stage is not made stale by a store acknowledge.
// Latency: fill request the cycle after allocation at the earliest; fill-buffer hit data in M.
`include "idscp_assert.svh"

module idscp_dc_mshr #(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain,
    localparam int unsigned N = Cfg.num_cmp_harts,
    localparam int unsigned MshrIdxW = (Cfg.mshrs > 1) ? $clog2(Cfg.mshrs) : 1
) (
    // Clock and reset
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    // M: fill-buffer lookup
    input  idscp_dc_pkg::line_addr_t                               m_line_i,
    input  idscp_dc_pkg::dword_sel_t                               m_dword_i,
    output logic                                                   m_fb_hit_o,
    output logic                                                   m_fb_bad_o,
    output idscp_pkg::dword_t                                      m_fb_data_o,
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
    // Poisoned or error fill beat (error event)
    output logic                                                   poison_o,
    output idscp_pkg::addr_t                                       poison_addr_o,
    output idscp_pkg::hart_id_t                                    poison_hart_o
);

  import idscp_pkg::*;
  import idscp_dc_pkg::*;

  `IDSCP_STATIC_ASSERT(g_cfg_check, idscp_cfg_pkg::cfg_check(Cfg), "idscp_dc_mshr: bad Cfg")

  localparam int unsigned M = Cfg.mshrs;
  localparam int unsigned DwordCodeW = 2 * CodeW;
  // Fill tags: the tag of a fill in flight names its entry (the fills' AXI IDs stay unique); an
  // entry takes a free tag when its request is accepted and gives it back with the last beat.
  localparam int unsigned MaxTags = 1 << MemTagW;
  localparam int unsigned Tags = (M < MaxTags) ? M : MaxTags;
  localparam int unsigned TagIdxW = (Tags > 1) ? $clog2(Tags) : 1;
  // Request spacing: a burst takes the read data channel for DwordsPerLine cycles; requests
  // closer than that only interleave the bursts' beats and delay the earlier lines' completion.
  localparam int unsigned PaceW = $clog2(DwordsPerLine);
  localparam logic [PaceW-1:0] PaceDone = PaceW'(DwordsPerLine - 1);

  // ---------------------------------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------------------------------
  logic [M-1:0] valid_q;
  logic [M-1:0] done_q;  // last beat received
  logic [M-1:0] bad_q;  // a beat was poisoned or in error
  logic [M-1:0] stale_q;
  logic [M-1:0] sent_q;
  logic [M-1:0] wr_q;  // handed to the write stage: the array writes it in the next cycle
  logic [M-1:0] linger_q;  // written: still matched until the lookups of that cycle are done
  line_addr_t line_q[M];
  hart_id_t hart_q[M];
  epoch_t epoch_q[M];
  dword_sel_t crit_q[M];
  dword_sel_t cnt_q[M];  // beats received so far (mod 4)
  logic [DwordsPerLine-1:0] beat_valid_q[M];
  logic [DwordsPerLine-1:0] beat_bad_q[M];
  logic [LineCodeW-1:0] code_q[M];

  // ---------------------------------------------------------------------------------------------
  // Fill response: entry (by its tag) and doubleword
  // ---------------------------------------------------------------------------------------------
  logic [MshrIdxW-1:0] tag_owner_q[Tags];
  logic [TagIdxW-1:0] rsp_tag;
  logic [MshrIdxW-1:0] rsp_idx;
  dword_sel_t rsp_dword;
  logic rsp_bad;
  logic [DwordCodeW-1:0] rsp_code;
  logic [M-1:0] rsp_at;  // the entry receiving the beat of this cycle

  assign rsp_tag   = fill_rsp_i.tag[TagIdxW-1:0];
  assign rsp_idx   = tag_owner_q[rsp_tag];
  assign rsp_dword = crit_q[rsp_idx] + cnt_q[rsp_idx];
  assign rsp_bad   = fill_rsp_i.poison || fill_rsp_i.error;

  for (genvar i = 0; i < M; i++) begin : g_rsp_at
    assign rsp_at[i] = fill_rsp_valid_i && (rsp_idx == MshrIdxW'(i));
  end

  // ---------------------------------------------------------------------------------------------
  // Lookups
  // ---------------------------------------------------------------------------------------------
  logic [MshrIdxW-1:0] wr_idx;
  logic [M-1:0] m_match;
  logic [M-1:0] w_match;
  logic [M-1:0] wr_cand;
  logic [M-1:0] stale_hit;
  logic [M-1:0] m_next_match;
  logic [M-1:0] w_next_match;

  for (genvar i = 0; i < M; i++) begin : g_match
    assign m_next_match[i] = valid_q[i] && !stale_q[i] && (line_q[i] == m_next_line_i);
    assign w_next_match[i] = valid_q[i] && !stale_q[i] && (line_q[i] == w_next_line_i);
    assign m_match[i] = valid_q[i] && !stale_q[i] && (line_q[i] == m_line_i);
    assign w_match[i] = valid_q[i] && !stale_q[i] && (line_q[i] == w_line_i);
    // A line handed to the write stage in this cycle or before is written whatever the store
    // acknowledge: the store update looks it up after the write.
    assign stale_hit[i] = stale_valid_i && valid_q[i] && (line_q[i] == stale_line_i)
                          && !wr_q[i] && !linger_q[i] && !(wr_gnt_i && (wr_idx == MshrIdxW'(i)));
    assign wr_cand[i] = valid_q[i] && done_q[i] && !bad_q[i] && !stale_q[i] && !wr_q[i]
                        && !linger_q[i];
  end

  assign m_next_match_o = |m_next_match;
  assign w_next_match_o = |w_next_match;

  always_comb begin
    m_fb_hit_o  = 1'b0;
    m_fb_bad_o  = 1'b0;
    m_fb_data_o = '0;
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

  always_comb begin
    w_match_o = 1'b0;
    w_match_idx_o = '0;
    w_beat_ready_o = 1'b0;
    for (int unsigned i = 0; i < M; i++) begin
      if (w_match[i]) begin
        w_match_o = 1'b1;
        w_match_idx_o = MshrIdxW'(i);
        w_beat_ready_o = beat_valid_q[i][w_dword_i] || done_q[i];
      end
    end
  end

  // Free entries: the lowest free index.
  always_comb begin
    free_o = 1'b0;
    free_idx_o = '0;
    for (int i = M - 1; i >= 0; i--) begin
      if (!valid_q[i]) begin
        free_o = 1'b1;
        free_idx_o = MshrIdxW'(i);
      end
    end
  end

  // Far prefetches of hart h: a free entry and a second one free or about to free (its line
  // complete, waiting for its array write), so that one stays for a near prefetch or a demand
  // miss; and no entry in use by another hart (several streams share the entries one line ahead
  // each).
  logic [M-1:0] soon_vec;
  logic         free2;
  assign soon_vec = ~valid_q | done_q;
  assign free2 = free_o && ((soon_vec & (soon_vec - 1'b1)) != '0);

  for (genvar h = 0; h < N; h++) begin : g_far_ok
    logic [M-1:0] other;
    for (genvar i = 0; i < M; i++) begin : g_other
      assign other[i] = valid_q[i] && (hart_q[i] != hart_id_t'(h + 1));
    end
    assign far_ok_o[h] = free2 && (other == '0);
  end

  // Line write: the lowest complete, clean entry not yet handed to the write stage.
  always_comb begin
    wr_valid_o = 1'b0;
    wr_idx = '0;
    for (int i = M - 1; i >= 0; i--) begin
      if (wr_cand[i]) begin
        wr_valid_o = 1'b1;
        wr_idx = MshrIdxW'(i);
      end
    end
  end
  assign wr_line_o = line_q[wr_idx];
  assign wr_data_o = code_q[wr_idx];

  // ---------------------------------------------------------------------------------------------
  // Fill requests in allocation order, each with a free tag, one per PaceDone + 1 cycles
  // ---------------------------------------------------------------------------------------------
  logic                rq_valid;
  logic [MshrIdxW-1:0] rq_idx;
  logic                rq_in_ready;
  logic                rq_fire;
  logic [    Tags-1:0] tag_busy_q;
  logic                held_q;  // the request was presented and not accepted
  logic [ TagIdxW-1:0] held_tag_q;
  logic                tag_free;
  logic [ TagIdxW-1:0] pick_tag;
  logic [ TagIdxW-1:0] rq_tag;
  logic [   PaceW-1:0] pace_q;  // cycles since the last request, saturating at PaceDone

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

  // The lowest free tag. A request presented and not accepted keeps its tag, so that a lower tag
  // freed in the meantime does not change the payload; no other request can take it.
  always_comb begin
    tag_free = 1'b0;
    pick_tag = '0;
    for (int i = Tags - 1; i >= 0; i--) begin
      if (!tag_busy_q[i]) begin
        tag_free = 1'b1;
        pick_tag = TagIdxW'(i);
      end
    end
  end

  // Valid from flops only; once presented it stays (only the handshake takes a tag or restarts
  // the spacing count).
  assign rq_tag = held_q ? held_tag_q : pick_tag;
  assign fill_req_valid_o = rq_valid && tag_free && (pace_q == PaceDone);
  assign rq_fire = fill_req_valid_o && fill_req_ready_i;

  always_comb begin
    fill_req_o = '0;
    fill_req_o.src = MEM_SRC_DC;
    fill_req_o.hart = hart_q[rq_idx];
    fill_req_o.epoch = epoch_q[rq_idx];
    fill_req_o.tag = MemTagW'(rq_tag);
    fill_req_o.addr = {line_q[rq_idx], crit_q[rq_idx], 3'b000};
    fill_req_o.write = 1'b0;
    fill_req_o.burst = 1'b1;
    fill_req_o.size = 2'd3;
    fill_req_o.privileged = 1'b1;
    fill_req_o.instr = 1'b0;
  end

  // Tags: taken at the request handshake, given back with the last beat (also of a shortened
  // completion), when the manager has freed the transaction's ID.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_busy_q <= '0;
      held_q <= 1'b0;
      pace_q <= PaceDone;
    end else begin
      held_q <= fill_req_valid_o && !fill_req_ready_i;
      if (rq_fire) begin
        pace_q <= '0;
      end else if (pace_q != PaceDone) begin
        pace_q <= pace_q + 1'b1;
      end
      for (int unsigned t = 0; t < Tags; t++) begin
        if (rq_fire && (rq_tag == TagIdxW'(t))) begin
          tag_busy_q[t] <= 1'b1;
        end else if (fill_rsp_valid_i && fill_rsp_i.last && (rsp_tag == TagIdxW'(t))) begin
          tag_busy_q[t] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_req_valid_o) begin
      held_tag_q <= rq_tag;
    end
    for (int unsigned t = 0; t < Tags; t++) begin
      if (rq_fire && (rq_tag == TagIdxW'(t))) begin
        tag_owner_q[t] <= rq_idx;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Fill responses
  // ---------------------------------------------------------------------------------------------
  logic rsp_expected;
  assign rsp_expected = tag_busy_q[rsp_tag] && valid_q[rsp_idx] && sent_q[rsp_idx]
                        && !done_q[rsp_idx] && !fill_rsp_i.write;

  idscp_secded_39_32_enc u_enc_lo (
      .data_i(fill_rsp_i.rdata[31:0]),
      .code_o(rsp_code[CodeW-1:0])
  );
  idscp_secded_39_32_enc u_enc_hi (
      .data_i(fill_rsp_i.rdata[63:32]),
      .code_o(rsp_code[DwordCodeW-1:CodeW])
  );

  assign beat_valid_o = fill_rsp_valid_i;
  assign beat_mshr_o = rsp_idx;
  assign beat_dword_o = rsp_dword;
  assign beat_data_o = fill_rsp_i.rdata;
  assign beat_bad_o = rsp_bad;
  assign beat_abort_o = fill_rsp_valid_i && fill_rsp_i.last && (cnt_q[rsp_idx] != 2'd3);

  assign poison_o = fill_rsp_valid_i && rsp_bad && !bad_q[rsp_idx];
  assign poison_addr_o = {line_q[rsp_idx], rsp_dword, 3'b000};
  assign poison_hart_o = hart_q[rsp_idx];

  // ---------------------------------------------------------------------------------------------
  // Entry registers
  // ---------------------------------------------------------------------------------------------
  for (genvar i = 0; i < M; i++) begin : g_entry
    logic alloc_here;
    logic rsp_here;
    logic free_here;

    assign alloc_here = alloc_i && (free_idx_o == MshrIdxW'(i));
    assign rsp_here   = rsp_at[i];
    // A finished entry frees when its written line is visible to lookups (the cycle after the
    // array write), or at once when it must not be allocated (an invalidate-all also cancels a
    // write in flight, see the array).
    assign free_here  = valid_q[i] && done_q[i] && (linger_q[i] || bad_q[i] || stale_q[i]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[i] <= 1'b0;
        done_q[i] <= 1'b0;
        bad_q[i] <= 1'b0;
        stale_q[i] <= 1'b0;
        sent_q[i] <= 1'b0;
        wr_q[i] <= 1'b0;
        linger_q[i] <= 1'b0;
        cnt_q[i] <= '0;
        beat_valid_q[i] <= '0;
        beat_bad_q[i] <= '0;
      end else begin
        wr_q[i] <= wr_gnt_i && (wr_idx == MshrIdxW'(i));
        linger_q[i] <= wr_q[i] && !free_here;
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
          if (free_here) begin
            valid_q[i] <= 1'b0;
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
            if (fill_rsp_i.last) begin
              done_q[i] <= 1'b1;
            end
          end
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (alloc_here) begin
        line_q[i]  <= alloc_line_i;
        hart_q[i]  <= alloc_hart_i;
        epoch_q[i] <= alloc_epoch_i;
        crit_q[i]  <= alloc_dword_i;
      end
      if (rsp_here) begin
        code_q[i][2*rsp_dword*CodeW+:DwordCodeW] <= rsp_code;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  `IDSCP_ASSERT(a_alloc_free, alloc_i |-> (free_o && rq_in_ready), clk_i, rst_ni)
  `IDSCP_ASSERT_ONEHOT0(a_w_match_onehot, w_match, clk_i, rst_ni)
  `IDSCP_ASSERT_ONEHOT0(a_m_match_onehot, m_match, clk_i, rst_ni)
  `IDSCP_ASSERT_ONEHOT0(a_w_next_onehot, w_next_match, clk_i, rst_ni)
  `IDSCP_ASSERT(a_rsp_owner, fill_rsp_valid_i |-> rsp_expected, clk_i, rst_ni)
  `IDSCP_ASSERT(a_rsp_src, fill_rsp_valid_i |-> (fill_rsp_i.src == MEM_SRC_DC), clk_i, rst_ni)
  `IDSCP_ASSERT(a_last_beat, (fill_rsp_valid_i && (cnt_q[rsp_idx] == 2'd3)) |-> fill_rsp_i.last,
                clk_i, rst_ni)
  `IDSCP_ASSERT_HANDSHAKE(a_fill_req_hs, fill_req_valid_o, fill_req_ready_i, fill_req_o, clk_i,
                          rst_ni)
  `IDSCP_ASSERT(a_wr_gnt, wr_gnt_i |-> wr_valid_o, clk_i, rst_ni)
  `IDSCP_ASSERT(a_rsp_tag, fill_rsp_valid_i |-> (32'(fill_rsp_i.tag) < Tags), clk_i, rst_ni)
  `IDSCP_ASSERT(a_held_tag_free, held_q |-> !tag_busy_q[held_tag_q], clk_i, rst_ni)
  `IDSCP_ASSERT(a_fire_tag_free, rq_fire |-> !tag_busy_q[rq_tag], clk_i, rst_ni)
  `IDSCP_ASSERT(a_writing_valid, ((wr_q | linger_q) & ~valid_q) == '0, clk_i, rst_ni)

endmodule
