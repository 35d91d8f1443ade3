// idscp_dc_stupd: store update of the data cache, pipelined: one store-buffer entry per cycle.
// Function: the store buffer presents the oldest entry acknowledged OKAY and not yet taken; its
// line is looked up through the array port (lk_*, X) and the lookup result captured in M. In G
// the two SECDED words of the entry's doubleword are corrected, merged with the entry's bytes and
// re-encoded, and the row is loaded into the array's write stage for the hit way (wr_*), written
// in W; a double-bit error in either word invalidates the way instead (the line is clean), a miss
// does nothing. done_o pulses in D, the cycle after W, when lookups read the new row.
// Ordering: an update reads its row in X, before the writes of the three older updates that are
// still in G, W or one cycle past W. Their doublewords (as written, injected flips included) are
// kept and forwarded into the row captured at the end of M, youngest first; a matching older
// invalidation turns the lookup into a miss, and so does a clear of the hit way by the arrays in
// the M cycle (m_cleared_i: a load's double-bit error in a clean line, an invalidate-all), which
// the lookup's read did not see. From the lookup request to W the set counts as busy:
// fills of the set wait (fill_block_o), so no fill overtakes an update of its line.
// A single-bit error corrected by the merge is reported on corr_* in G (the lower word's when both
// words have one); wr_word_o names the first word of the doubleword written (error injection).
// A line invalidation of an exclusive access (xi_*, Cfg.axi_exclusive) takes the same pipeline
// with priority over the store-buffer entry: a hit invalidates the way (no error event, inv_err_o
// stays low) and xi_done_o pulses in D instead of done_o.
// Write-back (Cfg.wb_dcache): an entry of a write-back segment that hits writes its row and the
// tag word with the dirty bit; one that misses goes to the eviction buffer as a partial line write
// (evb_*, with its hart, its line marked stale for the fill path, mark_*) and is done; it is
// retried (retry_o with done_o) when a fill of its line is in flight (it merges into the line once
// written), when the eviction buffer has no room, when its doubleword has a double-bit error (the
// way is invalidated, or written back when dirty, first) or when a dirty way of the set has a tag
// word error; so is every update that reaches G in the four cycles after a retry (updates stay in
// order). After a retry for a fill in flight no entry of a write-back segment is looked up until
// that fill is written into the arrays, or for HoldCycles (a fill dropped as bad or stale), so
// that the retries do not keep the set busy and hold the fill out. Line operations (lop_*:
// write-back of a named way, clean, flush or inval of a line) enter only when the pipeline is
// empty and the eviction buffer has room, and no lookup follows them until they leave W: a dirty
// way is pushed into the eviction buffer (its tag word corrected on the way; an uncorrectable one
// loses the line: tev_* event) and then invalidated (linv_o) or made clean (its tag word
// rewritten).
// The exclusive accesses' invalidations are line flushes.
// A scrubber check of a way corrects its words and tag word in place (cev_*), writes a dirty way
// with an uncorrectable word back (the word poisoned) and drops a clean one or one whose tag word
// is uncorrectable (tev_*).
// Latency: lookup grant + 1 (M) + 1 (G: merge, write stage loaded) + 1 (W) + 1 (D: done).
// Handshakes: lk_valid_o follows sb_valid_i or xi_valid_i; lk_gnt_i takes the presented one
// (take_o or xi_take_o); the array takes every row write in its G cycle (wr_gnt_i).
`include "idscp_assert.svh"

module idscp_dc_stupd #(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain,
    localparam int unsigned SbIdxW = $clog2(Cfg.sb_entries)
) (
    // Clock and reset
    input  logic                                                     clk_i,
    input  logic                                                     rst_ni,
    // Store-buffer entry waiting for its update, taken by the lookup grant
    input  logic                                                     sb_valid_i,
    input  logic                      [                  SbIdxW-1:0] sb_idx_i,
    input  idscp_dc_pkg::dword_addr_t                                sb_dword_i,
    input  logic                      [                         7:0] sb_be_i,
    input  idscp_pkg::dword_t                                        sb_data_i,
    input  idscp_pkg::hart_id_t                                      sb_hart_i,
    input  logic                                                     sb_wb_i,
    output logic                                                     take_o,
    output logic                                                     done_o,
    output logic                                                     retry_o,
    output logic                      [                  SbIdxW-1:0] done_idx_o,
    // Line invalidation of an exclusive access, taken by the lookup grant
    input  logic                                                     xi_valid_i,
    input  idscp_dc_pkg::line_addr_t                                 xi_line_i,
    input  idscp_pkg::hart_id_t                                      xi_hart_i,
    output logic                                                     xi_take_o,
    output logic                                                     xi_done_o,
    output logic                                                     xi_retry_o,
    // Line operation (Cfg.wb_dcache), taken by the lookup grant
    input  logic                                                     lop_valid_i,
    input  idscp_dc_pkg::lop_kind_e                                  lop_kind_i,
    input  idscp_dc_pkg::line_addr_t                                 lop_line_i,
    input  logic                                                     lop_way_i,
    output logic                                                     lop_take_o,
    output logic                                                     lop_done_o,
    output logic                                                     lop_retry_o,
    // Lookup through the array port (X) and its result (M)
    output logic                                                     lk_valid_o,
    output idscp_pkg::addr_t                                         lk_addr_o,
    output idscp_pkg::hart_id_t                                      lk_hart_o,
    input  logic                                                     lk_gnt_i,
    output logic                                                     lk_by_way_o,
    output logic                                                     lk_way_o,
    input  logic                                                     m_hit_i,
    input  logic                                                     m_way_i,
    input  logic                      [ idscp_dc_pkg::LineCodeW-1:0] m_row_i,
    input  logic                                                     m_dirty_i,
    input  logic                      [     idscp_dc_pkg::CodeW-1:0] m_tag_code_i,
    input  logic                                                     m_terr_dirty_i,
    input  logic                                                     m_inflight_i,
    // The hit way of the M-stage lookup is cleared by the arrays in this cycle
    input  logic                                                     m_cleared_i,
    // Fill written into the arrays in this cycle (the write register) and its line
    input  logic                                                     wq_fill_i,
    input  idscp_dc_pkg::line_addr_t                                 wq_line_i,
    // Row write and way invalidation (G)
    output logic                                                     wr_valid_o,
    output idscp_dc_pkg::line_addr_t                                 wr_line_o,
    output logic                                                     wr_way_o,
    output logic                      [ idscp_dc_pkg::LineCodeW-1:0] wr_data_o,
    input  logic                                                     wr_gnt_i,
    output logic                      [                         2:0] wr_word_o,
    input  logic                                                     wr_inj_i,
    input  logic                      [     idscp_dc_pkg::CodeW-1:0] wr_inj_mask_i,
    output logic                                                     wr_twr_o,
    output logic                                                     wr_tdirty_o,
    output logic                                                     linv_o,
    output logic                                                     inv_valid_o,
    output logic                                                     inv_err_o,
    output logic                      [                         6:0] inv_syndrome_o,
    output idscp_pkg::hart_id_t                                      g_hart_o,
    // Single-bit error corrected by the merge (one event per update, lower word first)
    output logic                                                     corr_valid_o,
    output idscp_pkg::addr_t                                         corr_addr_o,
    output logic                      [                         6:0] corr_syndrome_o,
    // Fill of a set with an update in flight: it waits
    input  idscp_dc_pkg::line_addr_t                                 fill_line_i,
    output logic                                                     fill_block_o,
    // Eviction buffer (Cfg.wb_dcache): room, push of a line or of a store's bytes
    input  logic                                                     evb_free_i,
    output logic                                                     evb_push_o,
    output idscp_dc_pkg::line_addr_t                                 evb_line_o,
    output logic                      [ idscp_dc_pkg::LineCodeW-1:0] evb_row_o,
    output logic                      [idscp_cfg_pkg::LineBytes-1:0] evb_strb_o,
    // The push holds a store's bytes (a missed update), not a line; its hart
    output logic                                                     evb_store_o,
    output idscp_pkg::hart_id_t                                      evb_hart_o,
    // A push that the eviction buffer may take in this cycle, from flops: its line, or with
    // push_set_o its set only (a way operation; every push is covered)
    output logic                                                     push_may_o,
    output idscp_dc_pkg::line_addr_t                                 push_line_o,
    output logic                                                     push_set_o,
    // Stale marking of a pushed line (fills of it in flight are dropped)
    output logic                                                     mark_valid_o,
    output idscp_dc_pkg::line_addr_t                                 mark_line_o,
    // Dirty line lost: uncorrectable tag word (set and way; syndrome)
    output logic                                                     tev_valid_o,
    output idscp_dc_pkg::line_addr_t                                 tev_line_o,
    output logic                      [                         6:0] tev_syndrome_o,
    // Scrubber correction (a way's word or tag word corrected in place; a clean way's tag word
    // lost)
    output logic                                                     cev_valid_o,
    output idscp_dc_pkg::line_addr_t                                 cev_line_o,
    output logic                      [                         6:0] cev_syndrome_o
);

  import idscp_pkg::*;
  import idscp_dc_pkg::*;

  `IDSCP_STATIC_ASSERT(g_cfg_check, idscp_cfg_pkg::cfg_check(Cfg), "idscp_dc_stupd: bad Cfg")

  localparam int unsigned Sets = Cfg.dc_bytes / (Cfg.dc_ways * idscp_cfg_pkg::LineBytes);
  localparam int unsigned IdxW = $clog2(Sets);
  localparam int unsigned DwordCodeW = 2 * CodeW;
  // Older updates whose writes a lookup does not see: in G, in W, and one cycle past W.
  localparam int unsigned FwdDepth = 2;  // kept ones; the one in G is forwarded directly

  `IDSCP_STATIC_ASSERT(g_fwd_check, FwdDepth >= 2, "idscp_dc_stupd: FwdDepth below 2")

  localparam bit Wb = Cfg.wb_dcache;
  localparam int unsigned TagW = LineAddrW - IdxW;
  localparam int unsigned StrbW = idscp_cfg_pkg::LineBytes;
  localparam int unsigned HoldCycles = 63;
  localparam int unsigned HoldW = $clog2(HoldCycles + 1);

  // An update in a stage: its store-buffer entry and bytes, a line invalidation (inv) or, with the
  // write-back cache, a line operation (lop, its kind and way; wb: the entry's segment is
  // write-back).
  typedef struct packed {
    logic              inv;
    logic              lop;
    lop_kind_e         kind;
    logic              way;
    logic              wb;
    logic [SbIdxW-1:0] idx;
    dword_addr_t       dword;
    logic [7:0]        be;
    dword_t            data;
    hart_id_t          hart;
  } upd_t;

  // A performed update kept for forwarding (valid bits apart): the doubleword as written, or an
  // invalidation.
  typedef struct packed {
    logic                  inv;
    line_addr_t            line;
    dword_sel_t            dsel;
    logic [DwordCodeW-1:0] code;
  } fwd_t;

  logic m_valid_q;
  upd_t m_q;
  logic g_valid_q;
  upd_t g_q;
  logic g_hit_q;
  logic g_way_q;
  logic [LineCodeW-1:0] g_row_q;
  logic g_dirty_q;
  logic [CodeW-1:0] g_tcode_q;
  logic g_terr_q;  // a dirty way of the set has a tag word error
  logic g_inflight_q;  // a fill of the line is in an MSHR or the line write
  logic w_valid_q;
  line_addr_t w_line_q;
  logic [SbIdxW-1:0] w_idx_q;
  logic w_inv_q;
  logic w_lop_q;
  logic w_retry_q;
  logic d_valid_q;
  logic [SbIdxW-1:0] d_idx_q;
  logic d_inv_q;
  logic d_lop_q;
  logic d_retry_q;
  logic [FwdDepth-1:0] fwd_vld_q;
  fwd_t fwd_q[FwdDepth];

  // ---------------------------------------------------------------------------------------------
  // X: lookup of the presented entry
  // ---------------------------------------------------------------------------------------------
  // A line invalidation goes first, then a line operation, then the store-buffer entry. With the
  // write-back cache the first two enter only into an empty pipeline with room in the eviction
  // buffer (they may push a line), and nothing enters behind them until they have left W; an
  // entry of a write-back segment needs room too (it may miss).
  logic lop_ok;
  logic lop_busy;
  logic wb_hold;  // entries of write-back segments wait for a fill
  logic sel_xi;
  logic sel_lop;
  logic sb_ok;
  upd_t lk_upd;
  dword_addr_t lk_dword;

  assign lop_ok = Wb && !m_valid_q && !g_valid_q && !w_valid_q && evb_free_i;
  assign lop_busy = Wb && ((m_valid_q && (m_q.lop || m_q.inv))
                           || (g_valid_q && (g_q.lop || g_q.inv))
                           || (w_valid_q && (w_lop_q || w_inv_q)));
  assign sel_xi = Cfg.axi_exclusive && xi_valid_i && (!Wb || lop_ok);
  assign sel_lop = Wb && lop_valid_i && lop_ok && !sel_xi;
  // A waiting line operation or invalidation lets the pipeline drain.
  assign sb_ok    = sb_valid_i && !lop_busy
                    && (!Wb || ((!sb_wb_i || (evb_free_i && !wb_hold)) && !lop_valid_i
                                && !xi_valid_i));
  assign lk_dword = sel_xi ? {xi_line_i, 2'b00} : sel_lop ? {lop_line_i, 2'b00} : sb_dword_i;
  assign lk_valid_o = sb_ok || sel_xi || sel_lop;
  assign lk_addr_o = {lk_dword, 3'b000};
  assign lk_hart_o = sel_xi ? xi_hart_i : sel_lop ? hart_id_t'(1) : sb_hart_i;
  assign take_o = lk_gnt_i && !sel_xi && !sel_lop;
  assign xi_take_o = lk_gnt_i && sel_xi;
  assign lop_take_o = lk_gnt_i && sel_lop;
  assign lk_by_way_o = lk_gnt_i && sel_lop && lop_by_way(lop_kind_i);
  assign lk_way_o = lop_way_i;

  always_comb begin
    lk_upd.inv   = sel_xi;
    lk_upd.lop   = sel_lop;
    lk_upd.kind  = lop_kind_i;
    lk_upd.way   = lop_way_i;
    lk_upd.wb    = Wb && !sel_xi && !sel_lop && sb_wb_i;
    lk_upd.idx   = sb_idx_i;
    lk_upd.dword = lk_dword;
    lk_upd.be    = (sel_xi || sel_lop) ? 8'h00 : sb_be_i;
    lk_upd.data  = sb_data_i;
    lk_upd.hart  = lk_hart_o;
  end

  // ---------------------------------------------------------------------------------------------
  // G: correct the two words of the doubleword, insert the store bytes, re-encode
  // ---------------------------------------------------------------------------------------------
  dword_sel_t                  dsel;
  line_addr_t                  g_line;
  logic       [           1:0] dbl;
  logic       [           1:0] sgl;
  logic       [           6:0] syn                                                           [2];
  dword_t                      old_data;
  dword_t                      new_data;
  logic       [DwordCodeW-1:0] new_code;
  logic       [ LineCodeW-1:0] merged;
  logic                        g_upd;  // the update is performed: a row write or a way clear

  assign dsel   = g_q.dword[1:0];
  assign g_line = g_q.dword[DwordAddrW-1:2];

  for (genvar k = 0; k < 2; k++) begin : g_word
    logic [CodeW-1:0] code;
    assign code = g_row_q[(2*dsel+k)*CodeW+:CodeW];

    idscp_secded_39_32_dec u_dec (
        .code_i      (code),
        .data_o      (old_data[32*k+:32]),
        .syndrome_o  (syn[k]),
        .single_err_o(sgl[k]),
        .double_err_o(dbl[k])
    );
    idscp_secded_39_32_enc u_enc (
        .data_i(new_data[32*k+:32]),
        .code_o(new_code[CodeW*k+:CodeW])
    );

    always_comb begin
      for (int unsigned b = 0; b < 4; b++) begin
        new_data[32*k+8*b+:8] = g_q.be[4*k+b] ? g_q.data[32*k+8*b+:8] : old_data[32*k+8*b+:8];
      end
    end
  end

  always_comb begin
    merged = g_row_q;
    merged[2*dsel*CodeW+:DwordCodeW] = new_code;
  end

  // A line invalidation clears the hit way whatever the row's check bits say.
  assign g_upd = g_valid_q && g_hit_q;
  // Line invalidations exist only with AXI exclusives (constant 0 otherwise).
  logic g_inv;
  logic d_inv;
  logic g_lop;  // a line operation or, with the write-back cache, an exclusive's invalidation
  logic g_wr;  // row write of a store update
  logic g_retry;  // the entry or operation is not performed: it is presented again
  line_addr_t g_wr_line;  // line of the row or tag word written (a way operation: its tag word's)
  logic g_fix;  // the scrubber rewrites the way corrected (row and tag word)
  logic [LineCodeW-1:0] g_fix_row;
  assign g_inv = Cfg.axi_exclusive && g_q.inv;
  assign d_inv = Cfg.axi_exclusive && d_inv_q;
  assign g_lop = Wb && (g_q.lop || g_q.inv);
  assign g_wr = g_upd && (dbl == 2'b00) && !g_inv && !g_lop && !g_retry;
  assign wr_valid_o = g_wr || g_fix;
  assign wr_line_o = g_wr_line;
  assign wr_way_o = g_way_q;
  assign wr_data_o = g_fix ? g_fix_row : merged;
  assign inv_valid_o = g_upd && !g_lop && ((dbl != 2'b00) || g_inv);
  assign inv_err_o = g_upd && !g_lop && (dbl != 2'b00) && !g_inv;
  // A retried entry in the shadow of another retry that finds a double-bit error still clears
  // (or, dirty, writes back) its way: the error stays in the array until then.
  assign inv_syndrome_o = dbl[0] ? syn[0] : syn[1];
  assign wr_word_o = {dsel, (g_q.be[3:0] == 4'h0)};
  assign g_hart_o = g_q.hart;
  // Corrections are reported only for a row that is written back (no double-bit error).
  assign corr_valid_o = wr_valid_o && wr_gnt_i && (sgl != 2'b00);
  assign corr_addr_o = {g_q.dword, !sgl[0], 2'b00};
  assign corr_syndrome_o = sgl[0] ? syn[0] : syn[1];

  // ---------------------------------------------------------------------------------------------
  // G, write-back: store updates of write-back lines, misses, line operations
  // ---------------------------------------------------------------------------------------------
  if (Wb) begin : g_wb
    logic [idscp_secded_pkg::DataWidth-1:0] tdata;
    logic [TagCheckW-1:0] tsyn;
    logic tsgl;
    logic tdbl;
    logic by_way;
    logic lop_push;  // a dirty way of the operation is written back
    logic lop_clear;  // the operation invalidates its way
    logic lop_clean;  // the operation keeps its way valid and makes it clean
    logic wb_miss;  // a write-back entry that missed: its bytes go to the eviction buffer
    line_addr_t op_line;
    logic scrub;  // a scrubber check of a valid way
    logic [WordsPerLine-1:0] s_sgl;
    logic [WordsPerLine-1:0] s_dbl;
    logic [6:0] s_syn[WordsPerLine];
    logic [6:0] s_first_syn;  // syndrome of the lowest word with an error
    logic s_lost;  // a dirty way whose tag word is uncorrectable: its line is lost
    logic s_unc;  // a clean way with an uncorrectable word: invalidated
    logic s_fix;

    // Scrubber check: every word of the row corrected and re-encoded.
    for (genvar k = 0; k < WordsPerLine; k++) begin : g_scrub_word
      logic [idscp_secded_pkg::DataWidth-1:0] wdata;
      idscp_secded_39_32_dec u_sdec (
          .code_i      (g_row_q[k*CodeW+:CodeW]),
          .data_o      (wdata),
          .syndrome_o  (s_syn[k]),
          .single_err_o(s_sgl[k]),
          .double_err_o(s_dbl[k])
      );
      idscp_secded_39_32_enc u_senc (
          .data_i(wdata),
          .code_o(g_fix_row[k*CodeW+:CodeW])
      );
    end

    always_comb begin
      s_first_syn = tsyn;
      for (int k = WordsPerLine - 1; k >= 0; k--) begin
        if (s_sgl[k] || s_dbl[k]) begin
          s_first_syn = s_syn[k];
        end
      end
    end

    // The way's tag word, corrected: the line address of a way named by set.
    idscp_secded_39_32_dec u_tag_dec (
        .code_i      (g_tcode_q),
        .data_o      (tdata),
        .syndrome_o  (tsyn),
        .single_err_o(tsgl),
        .double_err_o(tdbl)
    );

    assign by_way  = g_q.lop && lop_by_way(g_q.kind);
    assign op_line = by_way ? {tdata[TagW-1:0], g_line[IdxW-1:0]} : g_line;
    // A line operation looked up by its line may have missed a dirty way whose tag word is bad:
    // it waits for that way's write-back (the eviction request of the array) and tries again.
    assign wb_miss = g_valid_q && g_q.wb && !g_hit_q && !g_retry;
    always_comb begin
      lop_push  = 1'b0;
      lop_clear = 1'b0;
      lop_clean = 1'b0;
      if (g_valid_q && g_lop && g_hit_q && !(g_terr_q && !by_way)) begin
        if (g_q.inv) begin
          lop_push  = g_dirty_q;
          lop_clear = 1'b1;
        end else begin
          case (g_q.kind)
            LOP_WAY_FLUSH, LOP_LINE_FLUSH: begin
              lop_push  = g_dirty_q;
              lop_clear = 1'b1;
            end
            LOP_WAY_CLEAN, LOP_LINE_CLEAN: begin
              lop_push  = g_dirty_q;
              lop_clean = g_dirty_q && !tdbl;
              lop_clear = g_dirty_q && tdbl;
            end
            LOP_LINE_INVAL: begin
              lop_clear = 1'b1;
            end
            LOP_WAY_SCRUB: begin
              // Tag word uncorrectable: the way goes (a dirty line is lost). An uncorrectable
              // word: a dirty line is written back (the word poisoned), a clean one dropped.
              lop_push  = !tdbl && (s_dbl != '0) && g_dirty_q;
              lop_clear = tdbl || (s_dbl != '0);
            end
            default: ;
          endcase
        end
      end
    end

    // A store update of a write-back line writes the dirty bit with its row; a double-bit error
    // or a missed entry whose set has a bad dirty tag word retries (the array writes the way
    // back or invalidates it first).
    // Every update that reaches G in the four cycles after a retry retries too: they were taken
    // before the retried entry is offered again (its done reaches the store buffer in D), and the
    // updates of a doubleword must stay in order.
    logic       own_retry;
    logic [2:0] shadow_q;
    logic       wb_retry;  // an update of a write-back line that retries
    assign wb_retry = g_q.wb && ((g_hit_q && (dbl != 2'b00)) || (!g_hit_q && g_terr_q)
                                 || (!g_hit_q && (g_inflight_q || !evb_free_i)));
    assign own_retry = g_valid_q && (wb_retry || (g_lop && g_terr_q && !by_way));
    assign g_retry = own_retry || (g_valid_q && !g_lop && (shadow_q != '0));

    // Hold of the write-back entries after a retry for a fill in flight.
    logic                   hold_q;
    line_addr_t             hold_line_q;
    logic       [HoldW-1:0] hold_cnt_q;
    logic                   hold_set;
    assign hold_set = g_valid_q && g_q.wb && !g_hit_q && g_inflight_q;
    assign wb_hold  = hold_q;
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hold_q <= 1'b0;
        hold_cnt_q <= '0;
      end else if (hold_set) begin
        hold_q <= 1'b1;
        hold_cnt_q <= HoldW'(HoldCycles);
      end else if (hold_q) begin
        if ((wq_fill_i && (wq_line_i == hold_line_q)) || (hold_cnt_q == '0)) begin
          hold_q <= 1'b0;
        end
        hold_cnt_q <= hold_cnt_q - 1'b1;
      end
    end
    always_ff @(posedge clk_i) begin
      if (hold_set) begin
        hold_line_q <= g_line;
      end
    end
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        shadow_q <= '0;
      end else if (own_retry && !g_lop && (shadow_q == '0)) begin
        // Only a retry of its own, outside a shadow, starts one: the entries retried in the
        // shadow return in the order they were taken, each right behind the one before, so no
        // younger entry passes them; a shadow that renewed itself would retry a dense train of
        // updates for ever.
        shadow_q <= 3'd4;
      end else if (shadow_q != '0) begin
        shadow_q <= shadow_q - 1'b1;
      end
    end
    // The scrubber rewrites a valid way with a corrected word or tag word, or whose tag word's
    // dirty bit disagrees with the dirty flop (the way is then dirty: a spurious write-back is
    // harmless, a lost one is not).
    assign scrub = g_valid_q && g_q.lop && (g_q.kind == LOP_WAY_SCRUB) && g_hit_q;
    assign s_fix = scrub && !tdbl && (s_dbl == '0)
                   && ((s_sgl != '0) || tsgl || (tdata[TagW] != g_dirty_q));
    assign s_lost = scrub && tdbl && g_dirty_q;
    assign s_unc = scrub && !tdbl && (s_dbl != '0) && !g_dirty_q;
    assign g_fix = s_fix;
    assign cev_valid_o = (s_fix && ((s_sgl != '0) || tsgl)) || (scrub && tdbl && !g_dirty_q);
    assign cev_line_o = tdbl ? g_line : op_line;
    assign cev_syndrome_o = s_first_syn;
    assign wr_twr_o = (g_wr && g_q.wb) || lop_clean || s_fix;
    `IDSCP_ASSERT_IMPLY(a_retry_no_effect, g_retry && !g_lop, !evb_push_o && !wr_valid_o, clk_i,
                        rst_ni)
    assign wr_tdirty_o = s_fix ? (g_dirty_q || tdata[TagW]) : !lop_clean;
    assign linv_o = lop_clear;
    // The tag word of a cleaned way is written from the corrected tag.
    assign evb_push_o = (lop_push && !(by_way && tdbl)) || wb_miss;
    assign evb_line_o = wb_miss ? g_line : op_line;
    assign evb_row_o = wb_miss ? merged : g_row_q;
    assign evb_strb_o = wb_miss ? (StrbW'(g_q.be) << (8 * dsel)) : '1;
    assign evb_store_o = wb_miss;
    assign evb_hart_o = g_q.hart;
    // The push from flops, for the load-store unit's allocation holds: a write-back entry's miss
    // (wb_miss without its retry's decode: an entry of a write-back segment is neither an
    // operation nor an invalidation), or the dirty hit of an exclusive's invalidation, of a line
    // clean or flush (exactly the push), or of a way operation. A way operation pushes only when
    // its tag word is correctable (a scrubber check only with an uncorrectable word) and its line
    // is the corrected tag word's: it counts as a push of its set.
    logic miss_may;
    assign miss_may = g_valid_q && g_q.wb && !g_hit_q && !g_terr_q && !g_inflight_q && evb_free_i
                      && (shadow_q == '0);
    assign push_may_o = miss_may
                        || (g_valid_q && g_lop && g_hit_q && g_dirty_q
                            && (by_way || (!g_terr_q && (g_q.inv || (g_q.kind == LOP_LINE_CLEAN)
                                                         || (g_q.kind == LOP_LINE_FLUSH)))));
    assign push_line_o = g_line;
    assign push_set_o = by_way;
    `IDSCP_ASSERT_IMPLY(a_push_may, evb_push_o,
                        push_may_o && (evb_line_o[IdxW-1:0] == g_line[IdxW-1:0])
                        && (push_set_o || (evb_line_o == g_line)),
                        clk_i, rst_ni)
    // Outside the way operations the push from flops is the push.
    `IDSCP_ASSERT_IMPLY(a_push_exact, !push_set_o, push_may_o == evb_push_o, clk_i, rst_ni)
    assign g_wr_line = op_line;
    // A cache-block flush or inval also drops the fills of its line in flight (a fill that read
    // memory before the operation does not install the line after it).
    assign mark_valid_o = evb_push_o || (g_valid_q && g_q.lop && !g_retry
                                         && ((g_q.kind == LOP_LINE_FLUSH)
                                             || (g_q.kind == LOP_LINE_INVAL)));
    assign mark_line_o = evb_push_o ? evb_line_o : g_line;
    assign tev_valid_o = (lop_push && by_way && tdbl) || s_lost || s_unc;
    assign tev_line_o = s_unc ? op_line : g_line;
    assign tev_syndrome_o = s_unc ? s_first_syn : tsyn;
    logic unused_tag;
    assign unused_tag = ^{tdata[idscp_secded_pkg::DataWidth-1:TagW+1]};

    `IDSCP_ASSERT_IMPLY(a_push_room, evb_push_o, evb_free_i, clk_i, rst_ni)
    // Every dirty way that an operation clears reaches the eviction buffer (or is reported lost).
    `IDSCP_ASSERT_IMPLY(a_dirty_pushed,
                        lop_clear && g_dirty_q && !(g_q.lop && (g_q.kind == LOP_LINE_INVAL)),
                        evb_push_o || tev_valid_o, clk_i, rst_ni)
    `IDSCP_ASSERT(a_one_write, !(g_wr && g_fix), clk_i, rst_ni)
  end else begin : g_wt
    assign g_retry = 1'b0;
    assign wb_hold = 1'b0;
    assign g_wr_line = g_line;
    assign wr_twr_o = 1'b0;
    assign wr_tdirty_o = 1'b0;
    assign linv_o = 1'b0;
    assign evb_push_o = 1'b0;
    assign evb_line_o = '0;
    assign evb_row_o = '0;
    assign evb_strb_o = '0;
    assign evb_store_o = 1'b0;
    assign evb_hart_o = '0;
    assign push_may_o = 1'b0;
    assign push_line_o = '0;
    assign push_set_o = 1'b0;
    assign mark_valid_o = 1'b0;
    assign mark_line_o = '0;
    assign tev_valid_o = 1'b0;
    assign tev_line_o = '0;
    assign tev_syndrome_o = '0;
    assign cev_valid_o = 1'b0;
    assign cev_line_o = '0;
    assign cev_syndrome_o = '0;
    assign g_fix = 1'b0;
    assign g_fix_row = '0;
    logic unused_wb;
    assign unused_wb = ^{sb_wb_i, lop_valid_i, lop_kind_i, lop_line_i, lop_way_i, m_dirty_i,
                         m_tag_code_i, m_terr_dirty_i, m_inflight_i, wq_fill_i, wq_line_i,
                         evb_free_i, g_dirty_q, g_tcode_q, g_terr_q, g_inflight_q, w_retry_q};
  end

  // The doubleword as the array writes it: an armed data injection flips the first named word.
  fwd_t                  g_fwd;
  logic [DwordCodeW-1:0] inj_dw;
  logic                  g_fwd_vld;

  always_comb begin
    inj_dw = '0;
    if (wr_inj_i) begin
      inj_dw[wr_word_o[0]*CodeW+:CodeW] = wr_inj_mask_i;
    end
  end
  assign g_fwd.inv  = (dbl != 2'b00) || g_inv;
  assign g_fwd.line = g_line;
  assign g_fwd.dsel = dsel;
  assign g_fwd.code = new_code ^ inj_dw;
  // Line operations and retried entries write nothing that a younger update must see (nothing
  // follows a line operation into the pipeline).
  assign g_fwd_vld  = g_upd && !(Wb && (g_q.lop || g_retry));

  // ---------------------------------------------------------------------------------------------
  // M: the captured row, with the doublewords of the older updates it did not read
  // ---------------------------------------------------------------------------------------------
  // Candidates youngest first: the update in G, then the kept ones. Per doubleword the youngest
  // write of the line wins; an invalidation of the line younger than every such write (or any,
  // for the hit) makes the lookup a miss: its way was cleared after the read.
  fwd_t                       cand     [FwdDepth+1];
  logic       [   FwdDepth:0] cand_vld;
  line_addr_t                 m_line;
  logic                       m_inv;
  logic       [LineCodeW-1:0] m_row;

  assign m_line   = m_q.dword[DwordAddrW-1:2];
  assign cand[0]  = g_fwd;
  assign cand_vld = {fwd_vld_q, g_fwd_vld};
  for (genvar i = 0; i < FwdDepth; i++) begin : g_cand
    assign cand[i+1] = fwd_q[i];
  end

  always_comb begin
    m_inv = 1'b0;
    m_row = m_row_i;
    for (int i = FwdDepth; i >= 0; i--) begin
      if (cand_vld[i] && (cand[i].line == m_line)) begin
        if (cand[i].inv) begin
          m_inv = 1'b1;
        end else begin
          m_inv = 1'b0;
          m_row[cand[i].dsel*DwordCodeW+:DwordCodeW] = cand[i].code;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Fills wait while an update of their set is in X, M, G or W
  // ---------------------------------------------------------------------------------------------
  logic [IdxW-1:0] fill_idx;
  assign fill_idx = fill_line_i[IdxW-1:0];
  assign fill_block_o = (lk_valid_o && (lk_dword[2+:IdxW] == fill_idx))
                        || (m_valid_q && (m_q.dword[2+:IdxW] == fill_idx))
                        || (g_valid_q && (g_q.dword[2+:IdxW] == fill_idx))
                        || (w_valid_q && (w_line_q[IdxW-1:0] == fill_idx));

  // ---------------------------------------------------------------------------------------------
  // Done: every update, hit or miss, completes in D (retried ones with retry)
  // ---------------------------------------------------------------------------------------------
  assign done_o = d_valid_q && !d_inv && !(Wb && d_lop_q);
  assign retry_o = Wb && d_valid_q && d_retry_q;
  assign done_idx_o = d_idx_q;
  assign xi_done_o = d_valid_q && d_inv;
  assign xi_retry_o = Wb && d_valid_q && d_retry_q;
  assign lop_done_o = Wb && d_valid_q && d_lop_q;
  assign lop_retry_o = Wb && d_valid_q && d_retry_q;

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_valid_q <= 1'b0;
      g_valid_q <= 1'b0;
      w_valid_q <= 1'b0;
      d_valid_q <= 1'b0;
    end else begin
      m_valid_q <= lk_gnt_i;
      g_valid_q <= m_valid_q;
      w_valid_q <= g_valid_q;
      d_valid_q <= w_valid_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_vld_q <= '0;
    end else begin
      fwd_vld_q <= {fwd_vld_q[FwdDepth-2:0], g_fwd_vld};
    end
  end

  always_ff @(posedge clk_i) begin
    if (g_fwd_vld) begin
      fwd_q[0] <= g_fwd;
    end
    for (int unsigned i = 1; i < FwdDepth; i++) begin
      if (fwd_vld_q[i-1]) begin
        fwd_q[i] <= fwd_q[i-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (lk_gnt_i) begin
      m_q <= lk_upd;
    end
    if (m_valid_q) begin
      g_q     <= m_q;
      g_hit_q <= m_hit_i && !m_inv && !m_cleared_i;
      g_way_q <= m_way_i;
      g_row_q <= m_row;
    end
    if (g_valid_q) begin
      w_line_q <= g_line;
      w_idx_q  <= g_q.idx;
      w_inv_q  <= g_q.inv;
    end
    if (w_valid_q) begin
      d_idx_q <= w_idx_q;
      d_inv_q <= w_inv_q;
    end
  end

  if (Wb) begin : g_wb_regs
    always_ff @(posedge clk_i) begin
      if (m_valid_q) begin
        g_dirty_q <= m_dirty_i;
        g_tcode_q <= m_tag_code_i;
        g_terr_q <= m_terr_dirty_i;
        g_inflight_q <= m_inflight_i;
      end
    end
    // The W and D kinds (line operation, retry) are control: they select the done outputs.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        w_lop_q   <= 1'b0;
        w_retry_q <= 1'b0;
        d_lop_q   <= 1'b0;
        d_retry_q <= 1'b0;
      end else begin
        if (g_valid_q) begin
          w_lop_q   <= g_q.lop;
          w_retry_q <= g_retry;
        end
        if (w_valid_q) begin
          d_lop_q   <= w_lop_q;
          d_retry_q <= w_retry_q;
        end
      end
    end
  end else begin : g_no_wb_regs
    assign g_dirty_q = 1'b0;
    assign g_tcode_q = '0;
    assign g_terr_q = 1'b0;
    assign g_inflight_q = 1'b0;
    assign w_lop_q = 1'b0;
    assign w_retry_q = 1'b0;
    assign d_lop_q = 1'b0;
    assign d_retry_q = 1'b0;
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  `IDSCP_ASSERT(a_gnt_when_req, lk_gnt_i |-> lk_valid_o, clk_i, rst_ni)
  // A line invalidation writes no row and raises no error event.
  `IDSCP_ASSERT_IMPLY(a_xi_no_write, g_valid_q && g_inv, !wr_valid_o && !inv_err_o, clk_i, rst_ni)
  // The array's write stage takes an update row in the cycle it is offered.
  `IDSCP_ASSERT(a_wr_always_gnt, wr_valid_o |-> wr_gnt_i, clk_i, rst_ni)
  `IDSCP_ASSERT(a_wr_gnt_when_req, wr_gnt_i |-> (wr_valid_o || wr_twr_o), clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(a_valid_known, {m_valid_q, g_valid_q, w_valid_q, d_valid_q}, clk_i, rst_ni)

endmodule
