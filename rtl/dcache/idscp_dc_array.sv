// idscp_dc_array: tag and data arrays of the data cache, banked by set parity, with the write
// stage, the M-stage tag compare and the next-line check.
// Function: per way and per bank (even and odd sets) one tag RAM (tag + even parity) and one data
// RAM holding a whole line as eight SECDED (39,32) words, both one-read one-write. Valid bits are
// flops. In X the primary lookup (rd_*) reads tag and data of its bank and the tags of the
// prefetch target (line + 1, or line + 5 with far) in the other bank; the read rows of both
// address sources (pipeline request, internal user) are formed apart and selected last, by the
// late acceptance of the pipeline request (rd_pipe_i). Writes go through the write stage: a store
// update row (up_*, first) or a line fill (wr_*, victim way) is loaded into the write register
// and written from it in the next cycle, whatever the lookups do; a fill's
// valid bit is set one cycle after its write, so that a lookup that read the old tag in the write
// cycle also sees the old valid bits. A read of a row in its write cycle returns the old row: the
// MSHR keeps a written line matchable, and the store update reports done, one cycle after the
// write. up_inv_i clears the store update's way; an invalidate-all also cancels a fill in flight.
// Injection flips codeword bits of the next write loaded into the write register (data: word 0 of
// a fill, word up_word_i of an update, shown on up_inj_*; tag of a fill); done pulses in the write
// cycle. In M: hit, way, the addressed word and the hit way's row; a tag with bad parity never
// hits, its way is invalidated (m_tag_err_o); m_cleared_o: the way shown is cleared in this very
// cycle by another request (a load's double-bit error found in W, an invalidate-all), so a writer
// that looked it up must not take the hit; m_next_present_o: the prefetch target is cached or has
// a bad tag.
// Write-back (Cfg.wb_dcache): dirty flops beside the valid flops; the tag RAM word is {dirty, tag}
// under SECDED (check bits stored, zero bits not); a store update may write the tag word (up_twr_i:
// dirty up_tdirty_i) with or without its row; a line operation clears a way (up_linv_i). A tag word
// with a non-zero syndrome never hits: a clean way is invalidated, a dirty one (like a dirty way
// with a double-bit data error, inv_way_i / up_inv_i) is kept and named on ev_req_o for its
// write-back. A fill whose victim way is dirty is not granted: vic_req_o names the way, which the
// store update pipeline writes back and clears first. A lookup by way (rd_by_way_i, from the store
// update pipeline) answers in M for that way: hit = valid, its row, tag word and dirty bit.
// Memory self-test (Cfg.mbist): a collar per RAM; while any is tested every valid bit is held
// cleared and no fill sets its line valid.
// Latency: lookup result in the cycle after the read (M); a write is performed one cycle after
// its grant (wq_* shows the write register) and visible to lookups from the cycle after that.
`include "idscp_assert.svh"

module idscp_dc_array #(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain
) (
    // Clock and reset
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    // X: primary lookup read: the pipeline request's address or an internal user's
    input  logic                                                   rd_valid_i,
    input  logic                                                   rd_pipe_i,
    input  idscp_pkg::addr_t                                       rd_pipe_addr_i,
    input  logic                                                   rd_pipe_far_i,
    input  idscp_pkg::addr_t                                       rd_int_addr_i,
    input  logic                                                   rd_int_far_i,
    // Write stage: line fill (victim way); wr_offer_i: offered, before the store update's hold
    input  logic                                                   wr_offer_i,
    input  logic                                                   wr_valid_i,
    input  idscp_dc_pkg::line_addr_t                               wr_line_i,
    input  logic                     [idscp_dc_pkg::LineCodeW-1:0] wr_data_i,
    output logic                                                   wr_gnt_o,
    // Write stage: store update (data row of a given way), way invalidation of the store update
    input  logic                                                   up_valid_i,
    input  idscp_dc_pkg::line_addr_t                               up_line_i,
    input  logic                                                   up_way_i,
    input  logic                     [idscp_dc_pkg::LineCodeW-1:0] up_data_i,
    output logic                                                   up_gnt_o,
    input  logic                                                   up_inv_i,
    input  logic                     [                        2:0] up_word_i,
    output logic                                                   up_inj_o,
    output logic                     [    idscp_dc_pkg::CodeW-1:0] up_inj_mask_o,
    // Write-back (Cfg.wb_dcache): tag word write and way clear of the store update pipeline
    input  logic                                                   up_twr_i,
    input  logic                                                   up_tdirty_i,
    input  logic                                                   up_linv_i,
    // Write-back: lookup by way, victim and eviction requests, M-stage way view
    input  logic                                                   rd_by_way_i,
    input  logic                                                   rd_way_i,
    output logic                                                   vic_req_o,
    output idscp_dc_pkg::line_addr_t                               vic_line_o,
    output logic                                                   vic_way_o,
    output logic                                                   ev_req_o,
    output idscp_dc_pkg::line_addr_t                               ev_line_o,
    output logic                                                   ev_way_o,
    input  logic                                                   ev_take_i,
    output logic                                                   m_dirty_o,
    output logic                     [    idscp_dc_pkg::CodeW-1:0] m_tag_code_o,
    output logic                                                   m_terr_dirty_o,
    // Write-back: valid and dirty bits of one set (maintenance walk, scrubber)
    input  idscp_dc_pkg::line_addr_t                               vd_line_i,
    output logic                     [            Cfg.dc_ways-1:0] vd_valid_o,
    output logic                     [            Cfg.dc_ways-1:0] vd_dirty_o,
    // Error injection: data codeword of the next written word, tag codeword of the next fill
    input  idscp_pkg::inj_ctrl_t                                   inj_data_i,
    input  idscp_pkg::inj_ctrl_t                                   inj_tag_i,
    output logic                                                   inj_data_done_o,
    output logic                                                   inj_tag_done_o,
    // Write register: a fill written in this cycle and its line
    output logic                                                   wq_fill_o,
    output idscp_dc_pkg::line_addr_t                               wq_line_o,
    // M: lookup result of the previous cycle's read
    output logic                                                   m_hit_o,
    output logic                                                   m_way_o,
    output logic                     [    idscp_dc_pkg::CodeW-1:0] m_word_o,
    output logic                     [idscp_dc_pkg::LineCodeW-1:0] m_row_o,
    output logic                                                   m_tag_err_o,
    // The way shown in M is cleared in this cycle (a W-stage load's double-bit error in a clean
    // line, an invalidate-all)
    output logic                                                   m_cleared_o,
    output logic                                                   m_next_valid_o,
    output logic                                                   m_next_present_o,
    output idscp_dc_pkg::line_addr_t                               m_next_line_o,
    output logic                                                   m_far_o,
    // Invalidation: whole cache, one line in a given way
    input  logic                                                   inv_all_i,
    input  logic                                                   inv_way_valid_i,
    input  idscp_dc_pkg::line_addr_t                               inv_way_line_i,
    input  logic                                                   inv_way_i,
    // Memory self-test (Cfg.mbist; the input defaults to idle): broadcast request; responses of
    // the tag RAMs (index 2 * bank + way) and the data RAMs (4 + 2 * bank + way)
    input  idscp_pkg::mbist_req_t                                  bist_req_i = '0,
    output idscp_pkg::mbist_rsp_t    [                        7:0] bist_rsp_o
);

  import idscp_pkg::*;
  import idscp_dc_pkg::*;

  `IDSCP_STATIC_ASSERT(g_cfg_check, idscp_cfg_pkg::cfg_check(Cfg), "idscp_dc_array: bad Cfg")

  localparam int unsigned Ways = Cfg.dc_ways;
  localparam int unsigned Sets = Cfg.dc_bytes / (Ways * idscp_cfg_pkg::LineBytes);
  localparam int unsigned IdxW = $clog2(Sets);
  localparam int unsigned Banks = 2;  // even and odd sets
  localparam int unsigned Rows = Sets / Banks;
  localparam int unsigned RowW = IdxW - 1;
  localparam int unsigned TagW = LineAddrW - IdxW;
  localparam bit Wb = Cfg.wb_dcache;
  // Tag RAM word: the tag and its parity bit, or with the write-back cache the tag, the dirty bit
  // and the SECDED check bits of {0, dirty, tag}.
  localparam int unsigned TagRamW = Wb ? TagW + 1 + TagCheckW : TagW + 1;
  localparam int unsigned TagPadW = idscp_secded_pkg::DataWidth - TagW - 1;

  `IDSCP_STATIC_ASSERT(g_tag_check, TagPadW >= 0, "idscp_dc_array: tag word wider than 32 bits")

  typedef logic [IdxW-1:0] idx_t;
  typedef logic [RowW-1:0] row_t;
  typedef logic [TagW-1:0] tag_t;

  // Self-test fence of any RAM of the cache (from the collars' flops).
  logic [7:0] bist_fences;  // as bist_rsp_o
  logic bist_fence;

  assign bist_fence = |bist_fences;

  logic [Ways-1:0] valid_q  [Sets];
  logic [Ways-1:0] valid_d  [Sets];
  logic [Ways-1:0] dirty_q  [Sets];  // write-back only; constant 0 otherwise
  logic            rr_way_q;

  // SECDED codeword (39 bits, decoder order) of a stored write-back tag word.
  function automatic logic [CodeW-1:0] tag_code(logic [TagRamW-1:0] word);
    logic [CodeW-1:0] code;
    code = '0;
    code[TagW:0] = word[TagW:0];
    code[CodeW-1-:TagCheckW] = word[TagRamW-1-:TagCheckW];
    return code;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // X: read addresses
  // ---------------------------------------------------------------------------------------------
  // Tag RAM row of bank b for a lookup at addr: its own row in the lookup's bank; in the other
  // bank the row of the checked line, line + 1 or line + 5 (far, PfFar). Line + 1 of an even set
  // is in the same row of the odd bank, of an odd set in the next row of the even bank; line + 5
  // two rows further (the last sets wrap to row 0). The increments run in parallel with the bank
  // and far selects (RowW-bit increments by 1, 2 and 3 after the address adder).
  function automatic row_t tag_row(addr_t addr, logic far, logic bank);
    row_t row;
    logic odd;
    row = addr[LineOffW+1+:RowW];
    odd = addr[LineOffW];
    if (bank) begin
      return (odd || !far) ? row : row + row_t'(PfFar / 2);
    end
    if (!odd) begin
      return row;
    end
    return far ? row + row_t'(PfFar / 2 + 1) : row + row_t'(1);
  endfunction

  // The data RAMs' rows and banks of both address sources; each data RAM selects its own copy
  // (idscp_dc_rd_sel), so that no cell drives the macro pins of more than one RAM.
  addr_t rd_addr;
  logic  rd_far;
  row_t  rd_pipe_row;
  logic  rd_pipe_bank;
  row_t  rd_int_row;
  logic  rd_int_bank;

  assign rd_addr      = rd_pipe_i ? rd_pipe_addr_i : rd_int_addr_i;
  assign rd_far       = rd_pipe_i ? rd_pipe_far_i : rd_int_far_i;
  assign rd_pipe_row  = rd_pipe_addr_i[LineOffW+1+:RowW];
  assign rd_pipe_bank = rd_pipe_addr_i[LineOffW];
  assign rd_int_row   = rd_int_addr_i[LineOffW+1+:RowW];
  assign rd_int_bank  = rd_int_addr_i[LineOffW];

  // ---------------------------------------------------------------------------------------------
  // Write stage: the write register is loaded in one cycle and written in the next
  // ---------------------------------------------------------------------------------------------
  idx_t                 wr_idx;
  tag_t                 wr_tag;
  idx_t                 up_idx;
  logic                 victim;
  logic                 wq_valid_q;
  logic                 wq_fill_q;  // fill: tag and data of the victim way; else update: data
  idx_t                 wq_idx_q;
  logic                 wq_way_q;
  logic [  TagRamW-1:0] wq_tag_q;
  logic [LineCodeW-1:0] wq_data_q;
  logic                 wq_dinj_q;  // the write register's data holds an injected flip
  logic                 wq_tinj_q;  // the write register's tag holds an injected flip
  logic                 dinj_take;
  logic                 tinj_take;
  logic [    CodeW-1:0] dinj_word;
  logic [          2:0] dinj_sel;
  logic [LineCodeW-1:0] dinj_mask;
  logic [  TagRamW-1:0] tinj_mask;
  logic                 vs_valid_q;  // valid bit of the fill written in the previous cycle
  idx_t                 vs_idx_q;
  logic                 vs_way_q;
  logic [     Ways-1:0] pend_ways;  // ways of the fill's set with a fill write in flight
  logic                 victim_dirty;  // write-back: the fill's victim way holds a dirty line
  logic [  TagRamW-1:0] wr_tword;  // tag RAM word of the fill
  logic [  TagRamW-1:0] up_tword;  // write-back: tag RAM word of the store update's way
  logic                 wq_twe;  // the write register writes the tag RAM
  logic                 wq_dwe;  // the write register writes the data RAM
  logic                 wq_load;
  idx_t                 wq_idx_d;
  row_t                 wq_row_d;

  assign wr_idx   = wr_line_i[IdxW-1:0];
  assign wr_tag   = wr_line_i[LineAddrW-1:IdxW];
  assign up_idx   = up_line_i[IdxW-1:0];

  // The store update goes first; a fill is not taken in a cycle of an invalidate-all (its MSHR
  // entry turns stale and frees).
  // With the write-back cache a fill whose victim is dirty waits until the store update pipeline
  // has written the victim back and cleared it (vic_req_o).
  assign up_gnt_o = up_valid_i || (Wb && up_twr_i);
  assign wr_gnt_o = wr_valid_i && !up_gnt_o && !inv_all_i && !victim_dirty;

  if (Wb) begin : g_wb_tag
    logic [CodeW-1:0] wr_code;
    logic [CodeW-1:0] up_code;
    tag_t             up_tag;

    assign up_tag = up_line_i[LineAddrW-1:IdxW];
    idscp_secded_39_32_enc u_wr_enc (
        .data_i({TagPadW'(0), 1'b0, wr_tag}),
        .code_o(wr_code)
    );
    idscp_secded_39_32_enc u_up_enc (
        .data_i({TagPadW'(0), up_tdirty_i, up_tag}),
        .code_o(up_code)
    );
    assign wr_tword = {wr_code[CodeW-1-:TagCheckW], 1'b0, wr_tag};
    assign up_tword = {up_code[CodeW-1-:TagCheckW], up_tdirty_i, up_tag};
    logic unused_code;
    assign unused_code = ^{wr_code[idscp_secded_pkg::DataWidth-1:0],
                           up_code[idscp_secded_pkg::DataWidth-1:0]};
  end else begin : g_par_tag
    logic wr_tag_par;
    idscp_parity #(
        .Width(TagW)
    ) u_wr_parity (
        .data_i  (wr_tag),
        .parity_o(wr_tag_par)
    );
    assign wr_tword = {wr_tag_par, wr_tag};
    assign up_tword = '0;
    logic unused_up;
    assign unused_up = ^{up_twr_i, up_tdirty_i, wr_offer_i};
  end

  // Victim: the first invalid way of the set, else the round-robin way. A way with a fill write
  // in flight counts as valid.
  always_comb begin
    pend_ways = '0;
    if (wq_valid_q && wq_fill_q && (wq_idx_q == wr_idx)) begin
      pend_ways[(Ways>1)?wq_way_q : 1'b0] = 1'b1;
    end
    if (vs_valid_q && (vs_idx_q == wr_idx)) begin
      pend_ways[(Ways>1)?vs_way_q : 1'b0] = 1'b1;
    end
  end

  always_comb begin
    victim = 1'b0;
    if (Ways > 1) begin
      if (!valid_q[wr_idx][0] && !pend_ways[0]) begin
        victim = 1'b0;
      end else if (!valid_q[wr_idx][Ways-1] && !pend_ways[Ways-1]) begin
        victim = 1'b1;
      end else begin
        victim = rr_way_q;
      end
    end
  end

  assign victim_dirty = Wb && valid_q[wr_idx][(Ways>1)?victim : 1'b0]
                        && dirty_q[wr_idx][(Ways>1)?victim : 1'b0];
  assign vic_req_o = wr_offer_i && victim_dirty;
  assign vic_line_o = LineAddrW'(wr_idx);
  assign vic_way_o = victim;

  // Injection: an armed control flips the next write loaded into the write register. The
  // control stays armed until it sees done (the RAM write cycle), so a write loaded in that
  // cycle is not flipped a second time.
  assign dinj_take = inj_data_i.armed && !(wq_valid_q && wq_dinj_q) && (up_valid_i || wr_gnt_o);
  assign tinj_take = inj_tag_i.armed && !(wq_valid_q && wq_tinj_q)
                     && (wr_gnt_o || (Wb && up_gnt_o && up_twr_i));

  assign dinj_word = CodeW'(inj_mask(inj_data_i, CodeW));

  assign dinj_sel = up_valid_i ? up_word_i : 3'd0;
  for (genvar k = 0; k < WordsPerLine; k++) begin : g_dinj
    assign dinj_mask[k*CodeW+:CodeW] = (dinj_take && (dinj_sel == 3'(k))) ? dinj_word : '0;
  end
  assign tinj_mask = tinj_take ? TagRamW'(inj_mask(inj_tag_i, TagRamW)) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wq_valid_q <= 1'b0;
      wq_fill_q  <= 1'b0;
      wq_dinj_q  <= 1'b0;
      wq_tinj_q  <= 1'b0;
      vs_valid_q <= 1'b0;
    end else begin
      wq_valid_q <= up_gnt_o || wr_gnt_o;
      wq_fill_q  <= wr_gnt_o;
      wq_dinj_q  <= dinj_take;
      wq_tinj_q  <= tinj_take;
      vs_valid_q <= wq_valid_q && wq_fill_q && !inv_all_i && !bist_fence;
    end
  end

  assign inj_data_done_o = wq_valid_q && wq_dinj_q;
  // The flip applied to the store update row loaded in this cycle (word up_word_i).
  assign up_inj_o = dinj_take && up_valid_i;
  assign up_inj_mask_o = dinj_word;
  assign inj_tag_done_o = wq_valid_q && wq_tinj_q;

  // Index of the write loaded into the write register; its row also loads the RAMs' write row
  // copies.
  assign wq_load = up_gnt_o || wr_gnt_o;
  assign wq_idx_d = up_gnt_o ? up_idx : wr_idx;
  assign wq_row_d = wq_idx_d[IdxW-1:1];

  always_ff @(posedge clk_i) begin
    if (up_gnt_o) begin
      wq_idx_q  <= up_idx;
      wq_way_q  <= (Ways > 1) ? up_way_i : 1'b0;
      wq_data_q <= up_data_i ^ dinj_mask;
      if (Wb) begin
        wq_tag_q <= up_tword ^ tinj_mask;
      end
    end else if (wr_gnt_o) begin
      wq_idx_q  <= wr_idx;
      wq_way_q  <= victim;
      wq_tag_q  <= wr_tword ^ tinj_mask;
      wq_data_q <= wr_data_i ^ dinj_mask;
    end
    if (wq_valid_q && wq_fill_q) begin
      vs_idx_q <= wq_idx_q;
      vs_way_q <= wq_way_q;
    end
  end

  // Write enables of the write register: without the write-back cache every write writes the data
  // RAM and fills write the tag RAM; with it a store update writes its row (up_valid_i), its tag
  // word (up_twr_i) or both.
  if (Wb) begin : g_wb_we
    logic wq_twe_q;
    logic wq_dwe_q;
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wq_twe_q <= 1'b0;
        wq_dwe_q <= 1'b0;
      end else begin
        wq_twe_q <= wr_gnt_o || (up_gnt_o && up_twr_i);
        wq_dwe_q <= wr_gnt_o || up_valid_i;
      end
    end
    assign wq_twe = wq_twe_q;
    assign wq_dwe = wq_dwe_q;
  end else begin : g_we
    assign wq_twe = wq_fill_q;
    assign wq_dwe = 1'b1;
  end

  assign wq_fill_o = wq_valid_q && wq_fill_q;
  assign wq_line_o = {wq_tag_q[TagW-1:0], wq_idx_q};

  // ---------------------------------------------------------------------------------------------
  // RAMs
  // ---------------------------------------------------------------------------------------------
  logic [  TagRamW-1:0] tag_rdata [Banks][Ways];
  logic [LineCodeW-1:0] data_rdata[Banks][Ways];

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    row_t trow_pipe;
    row_t trow_int;
    row_t trow;
    logic wq_here;

    assign trow_pipe = tag_row(rd_pipe_addr_i, rd_pipe_far_i, b[0]);
    assign trow_int = tag_row(rd_int_addr_i, rd_int_far_i, b[0]);
    assign trow = rd_pipe_i ? trow_pipe : trow_int;
    assign wq_here = wq_valid_q && (wq_idx_q[0] == b[0]);

    for (genvar w = 0; w < Ways; w++) begin : g_way
      logic wsel;
      row_t drow;
      logic dre;
      // Write rows: one register copy per RAM, loaded with the write register's index, so that
      // each copy drives one RAM's write address pins only.
      (* keep = "true" *)
      row_t wrow_tag_q;
      (* keep = "true" *)
      row_t wrow_data_q;

      assign wsel = wq_here && ((Ways == 1) || (wq_way_q == w[0]));

      // The keep attribute on each process keeps the copies as separate flops (identical flops
      // are merged otherwise).
      (* keep = "true" *)
      always_ff @(posedge clk_i) begin
        if (wq_load) begin
          wrow_tag_q <= wq_row_d;
        end
      end

      (* keep = "true" *)
      always_ff @(posedge clk_i) begin
        if (wq_load) begin
          wrow_data_q <= wq_row_d;
        end
      end

      // One read select per data RAM, kept as its own hierarchy by synthesis (see
      // idscp_dc_rd_sel).
      (* keep_hierarchy = "true" *)
      idscp_dc_rd_sel #(
          .RowW(RowW)
      ) u_rd_sel (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .rd_valid_i (rd_valid_i),
          .sel_pipe_i (rd_pipe_i),
          .pipe_row_i (rd_pipe_row),
          .pipe_prim_i(rd_pipe_bank == b[0]),
          .int_row_i  (rd_int_row),
          .int_prim_i (rd_int_bank == b[0]),
          .row_o      (drow),
          .en_o       (dre)
      );

      // Memory self-test collars between the RAM ports and the RAMs.
      logic                 tag_re;
      row_t                 tag_raddr;
      logic                 tag_we;
      row_t                 tag_waddr;
      logic [  TagRamW-1:0] tag_wdata;
      logic                 data_re;
      row_t                 data_raddr;
      logic                 data_we;
      row_t                 data_waddr;
      logic [LineCodeW-1:0] data_wdata;

      idscp_mbist_collar #(
          .Enable(Cfg.mbist),
          .Index (int'(idscp_mbist_pkg::MB_DC_TAG_B0W0) + 2 * b + w),
          .Width (TagRamW),
          .Depth (Rows)
      ) u_tag_collar (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .bist_req_i  (bist_req_i),
          .bist_rsp_o  (bist_rsp_o[2*b+w]),
          .fence_o     (bist_fences[2*b+w]),
          .func_re_i   (rd_valid_i),
          .func_raddr_i(trow),
          .func_we_i   (wsel && wq_twe),
          .func_waddr_i(wrow_tag_q),
          .func_wdata_i(wq_tag_q),
          .ram_re_o    (tag_re),
          .ram_raddr_o (tag_raddr),
          .ram_we_o    (tag_we),
          .ram_waddr_o (tag_waddr),
          .ram_wdata_o (tag_wdata),
          .ram_rdata_i (tag_rdata[b][w])
      );

      idscp_mbist_collar #(
          .Enable(Cfg.mbist),
          .Index (int'(idscp_mbist_pkg::MB_DC_DATA_B0W0) + 2 * b + w),
          .Width (LineCodeW),
          .Depth (Rows)
      ) u_data_collar (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .bist_req_i  (bist_req_i),
          .bist_rsp_o  (bist_rsp_o[4+2*b+w]),
          .fence_o     (bist_fences[4+2*b+w]),
          .func_re_i   (dre),
          .func_raddr_i(drow),
          .func_we_i   (wsel && wq_dwe),
          .func_waddr_i(wrow_data_q),
          .func_wdata_i(wq_data_q),
          .ram_re_o    (data_re),
          .ram_raddr_o (data_raddr),
          .ram_we_o    (data_we),
          .ram_waddr_o (data_waddr),
          .ram_wdata_o (data_wdata),
          .ram_rdata_i (data_rdata[b][w])
      );

      idscp_ram_1r1w #(
          .Width(TagRamW),
          .Depth(Rows)
      ) u_tag_ram (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .re_i   (tag_re),
          .raddr_i(tag_raddr),
          .rdata_o(tag_rdata[b][w]),
          .we_i   (tag_we),
          .waddr_i(tag_waddr),
          .wdata_i(tag_wdata)
      );

      idscp_ram_1r1w #(
          .Width(LineCodeW),
          .Depth(Rows)
      ) u_data_ram (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .re_i   (data_re),
          .raddr_i(data_raddr),
          .rdata_o(data_rdata[b][w]),
          .we_i   (data_we),
          .waddr_i(data_waddr),
          .wdata_i(data_wdata)
      );

      `IDSCP_ASSERT(a_wrow_tag, wq_valid_q |-> (wrow_tag_q == wq_idx_q[IdxW-1:1]), clk_i, rst_ni)
      `IDSCP_ASSERT(a_wrow_data, wq_valid_q |-> (wrow_data_q == wq_idx_q[IdxW-1:1]), clk_i, rst_ni)
    end
  end

  // Responses and fences of absent ways.
  if (Ways < 2) begin : g_no_way1_bist
    for (genvar b = 0; b < Banks; b++) begin : g_bank
      assign bist_rsp_o[2*b+1] = '0;
      assign bist_rsp_o[4+2*b+1] = '0;
      assign bist_fences[2*b+1] = 1'b0;
      assign bist_fences[4+2*b+1] = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // M: tag compare, word select, next-line check
  // ---------------------------------------------------------------------------------------------
  logic                   m_lookup_q;
  line_addr_t             m_line_q;
  logic       [      2:0] m_word_sel_q;
  logic                   m_far_q;
  line_addr_t             m_next_line;
  idx_t                   m_idx;
  idx_t                   m_next_idx;
  logic                   m_bank;
  logic       [ Ways-1:0] way_hit;
  logic       [ Ways-1:0] way_perr;
  logic       [ Ways-1:0] next_hit;
  logic       [CodeW-1:0] prim_code                                                         [Ways];
  logic                   m_byway_q;  // write-back: a lookup by way (store update pipeline)
  logic                   m_bway_q;

  // A lookup by way reads the set for the store update pipeline only: no hit compare, no tag
  // check of its own, no next-line check.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_lookup_q <= 1'b0;
    end else begin
      m_lookup_q <= rd_valid_i && !(Wb && rd_by_way_i);
    end
  end

  if (Wb) begin : g_byway_q
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        m_byway_q <= 1'b0;
      end else begin
        m_byway_q <= rd_valid_i && rd_by_way_i;
      end
    end
    always_ff @(posedge clk_i) begin
      if (rd_valid_i) begin
        m_bway_q <= rd_way_i;
      end
    end
  end else begin : g_no_byway_q
    assign m_byway_q = 1'b0;
    assign m_bway_q  = 1'b0;
    logic unused_byway;
    assign unused_byway = ^{rd_by_way_i, rd_way_i};
  end

  always_ff @(posedge clk_i) begin
    if (rd_valid_i) begin
      m_line_q <= rd_addr[AddrW-1:LineOffW];
      m_word_sel_q <= rd_addr[4:2];
      m_far_q <= rd_far;
    end
  end

  // The incremented line runs from flops, in parallel with the RAM access.
  assign m_next_line = m_line_q + (m_far_q ? LineAddrW'(PfFar) : LineAddrW'(PfNear));
  assign m_idx = m_line_q[IdxW-1:0];
  assign m_next_idx = m_next_line[IdxW-1:0];
  assign m_bank = m_idx[0];

  for (genvar w = 0; w < Ways; w++) begin : g_cmp
    logic [TagRamW-1:0] prim_tag;
    logic [TagRamW-1:0] next_tag;
    logic               par;
    logic               next_par;

    assign prim_tag = m_bank ? tag_rdata[1][w] : tag_rdata[0][w];
    assign next_tag = m_bank ? tag_rdata[0][w] : tag_rdata[1][w];

    // The tag check runs beside the compare of the stored tag bits: parity, or the tag word's
    // syndrome (its correction is not needed here: a bad word never hits).
    if (Wb) begin : g_syn
      logic [TagCheckW-1:0] syn;
      logic [TagCheckW-1:0] nsyn;
      logic [idscp_secded_pkg::DataWidth-1:0] unused_data;
      logic [idscp_secded_pkg::DataWidth-1:0] unused_ndata;
      logic [1:0] unused_flags;
      assign prim_code[w] = tag_code(prim_tag);
      idscp_secded_39_32_dec u_rd_dec (
          .code_i      (prim_code[w]),
          .data_o      (unused_data),
          .syndrome_o  (syn),
          .single_err_o(unused_flags[0]),
          .double_err_o(unused_flags[1])
      );
      logic [1:0] unused_nflags;
      idscp_secded_39_32_dec u_nx_dec (
          .code_i      (tag_code(next_tag)),
          .data_o      (unused_ndata),
          .syndrome_o  (nsyn),
          .single_err_o(unused_nflags[0]),
          .double_err_o(unused_nflags[1])
      );
      assign par = (syn != '0);
      assign next_par = (nsyn != '0);
    end else begin : g_par
      idscp_parity #(
          .Width(TagRamW)
      ) u_rd_parity (
          .data_i  (prim_tag),
          .parity_o(par)
      );
      idscp_parity #(
          .Width(TagRamW)
      ) u_nx_parity (
          .data_i  (next_tag),
          .parity_o(next_par)
      );
      assign prim_code[w] = '0;
    end
    assign way_perr[w] = m_lookup_q && valid_q[m_idx][w] && par;
    assign way_hit[w] = m_lookup_q && valid_q[m_idx][w] && !par
                        && (prim_tag[TagW-1:0] == m_line_q[LineAddrW-1:IdxW]);
    // A bad tag counts as present: no prefetch next to a line that the next lookup repairs.
    assign next_hit[w] = m_lookup_q && valid_q[m_next_idx][w]
                         && (next_par || (next_tag[TagW-1:0] == m_next_line[LineAddrW-1:IdxW]));
  end

  logic [LineCodeW-1:0] hit_row;
  logic                 hit_way;
  logic                 sel_way;  // the way whose row is shown: hit way, or the named way
  assign hit_way = (Ways > 1) ? way_hit[Ways-1] : 1'b0;
  assign sel_way = (Ways > 1) ? (m_byway_q ? m_bway_q : hit_way) : 1'b0;
  assign hit_row = m_bank ? data_rdata[1][sel_way] : data_rdata[0][sel_way];

  assign m_hit_o = (|way_hit) || (m_byway_q && valid_q[m_idx][sel_way]);
  assign m_way_o = sel_way;
  assign m_dirty_o = Wb && dirty_q[m_idx][sel_way];
  assign m_tag_code_o = prim_code[sel_way];
  assign m_terr_dirty_o = Wb && ((way_perr & dirty_q[m_idx]) != '0);
  assign m_row_o = hit_row;
  assign m_word_o = hit_row[m_word_sel_q*CodeW+:CodeW];
  assign m_tag_err_o = |way_perr;
  assign m_next_valid_o = m_lookup_q;
  assign m_next_present_o = |next_hit;
  assign m_next_line_o = m_next_line;
  assign m_far_o = m_far_q;

  // ---------------------------------------------------------------------------------------------
  // Valid bits, dirty bits and the round-robin victim pointer
  // ---------------------------------------------------------------------------------------------
  idx_t inv_way_idx;
  logic inv_way_w;
  logic up_way_w;
  assign inv_way_idx = inv_way_line_i[IdxW-1:0];
  assign inv_way_w = (Ways > 1) ? inv_way_i : 1'b0;
  assign up_way_w = (Ways > 1) ? up_way_i : 1'b0;

  // A dirty way is never invalidated for an error (its stores would be lost): it is kept and
  // written back through the eviction request. Without the write-back cache no way is dirty.
  logic [Ways-1:0] perr_clear;
  logic            inv_way_clear;
  logic            up_inv_clear;
  for (genvar w = 0; w < Ways; w++) begin : g_perr_clear
    assign perr_clear[w] = way_perr[w] && !(Wb && dirty_q[m_idx][w]);
  end
  assign inv_way_clear = inv_way_valid_i && !(Wb && dirty_q[inv_way_idx][inv_way_w]);
  assign up_inv_clear = up_inv_i && !(Wb && dirty_q[up_idx][up_way_w]);
  // A W-stage clear of the way shown in M: the M lookup read its valid bit before the clear. The
  // store update pipeline's own clears reach its younger lookups by its forwarding instead.
  assign m_cleared_o = inv_all_i || (inv_way_clear && (inv_way_idx == m_idx)
                                     && (inv_way_w == sel_way));

  // Clears first (ECC and parity errors of lines read earlier), then the valid bit of the fill
  // written in the previous cycle (its line was never the one being cleared), then
  // invalidate-all.
  always_comb begin
    for (int unsigned s = 0; s < Sets; s++) begin
      valid_d[s] = valid_q[s];
    end
    for (int unsigned w = 0; w < Ways; w++) begin
      if (perr_clear[w]) begin
        valid_d[m_idx][w] = 1'b0;
      end
    end
    if (inv_way_clear) begin
      valid_d[inv_way_idx][inv_way_w] = 1'b0;
    end
    if (up_inv_clear) begin
      valid_d[up_idx][up_way_w] = 1'b0;
    end
    if (Wb && up_linv_i) begin
      valid_d[up_idx][up_way_w] = 1'b0;
    end
    if (vs_valid_q) begin
      valid_d[vs_idx_q][(Ways>1)?vs_way_q : 1'b0] = 1'b1;
    end
    if (inv_all_i || bist_fence) begin
      for (int unsigned s = 0; s < Sets; s++) begin
        valid_d[s] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < Sets; s++) begin
        valid_q[s] <= '0;
      end
      rr_way_q <= 1'b0;
    end else begin
      valid_q <= valid_d;
      if (wr_gnt_o) begin
        rr_way_q <= !rr_way_q;
      end
    end
  end

  if (Wb) begin : g_dirty
    logic [Ways-1:0] dirty_d[Sets];
    // Dirty: set or cleared by a store update's tag word write (at its grant), cleared with every
    // clear of the valid bit and by a fill; invalidate-all discards dirty lines.
    always_comb begin
      for (int unsigned s = 0; s < Sets; s++) begin
        dirty_d[s] = dirty_q[s] & valid_d[s];
      end
      if (up_gnt_o && up_twr_i) begin
        dirty_d[up_idx][up_way_w] = up_tdirty_i;
      end
      if (vs_valid_q) begin
        dirty_d[vs_idx_q][(Ways>1)?vs_way_q : 1'b0] = 1'b0;
      end
      if (inv_all_i) begin
        for (int unsigned s = 0; s < Sets; s++) begin
          dirty_d[s] = '0;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int unsigned s = 0; s < Sets; s++) begin
          dirty_q[s] <= '0;
        end
      end else begin
        dirty_q <= dirty_d;
      end
    end

    // Eviction request: one dirty way with a tag word error (M), a double-bit data error of a
    // load (W) or of a store update (G); held until the store update pipeline takes it. A request
    // found while one is held is dropped: the access that found it replays and finds it again.
    logic            ev_valid_q;
    idx_t            ev_idx_q;
    logic            ev_way_q;
    logic            ev_set;
    idx_t            ev_idx_d;
    logic            ev_way_d;
    logic [Ways-1:0] perr_dirty;

    assign perr_dirty = way_perr & dirty_q[m_idx];
    always_comb begin
      ev_set   = 1'b0;
      ev_idx_d = m_idx;
      ev_way_d = 1'b0;
      if (perr_dirty != '0) begin
        ev_set   = 1'b1;
        ev_way_d = (Ways > 1) ? !perr_dirty[0] : 1'b0;
      end else if (inv_way_valid_i && !inv_way_clear) begin
        ev_set   = 1'b1;
        ev_idx_d = inv_way_idx;
        ev_way_d = inv_way_w;
      end else if (up_inv_i && !up_inv_clear) begin
        ev_set   = 1'b1;
        ev_idx_d = up_idx;
        ev_way_d = up_way_w;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ev_valid_q <= 1'b0;
      end else if (ev_set && (!ev_valid_q || ev_take_i)) begin
        ev_valid_q <= 1'b1;
      end else if (ev_take_i || inv_all_i) begin
        ev_valid_q <= 1'b0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (ev_set && (!ev_valid_q || ev_take_i)) begin
        ev_idx_q <= ev_idx_d;
        ev_way_q <= ev_way_d;
      end
    end

    assign ev_req_o   = ev_valid_q;
    assign ev_line_o  = LineAddrW'(ev_idx_q);
    assign ev_way_o   = ev_way_q;
    assign vd_valid_o = valid_q[vd_line_i[IdxW-1:0]];
    assign vd_dirty_o = dirty_q[vd_line_i[IdxW-1:0]];

    // Dirty implies valid.
    for (genvar s = 0; s < Sets; s++) begin : g_dirty_check
      `IDSCP_ASSERT(a_dirty_valid, (dirty_q[s] & ~valid_q[s]) == '0, clk_i, rst_ni)
    end
    `IDSCP_ASSERT_IMPLY(a_ev_take, ev_take_i, ev_valid_q, clk_i, rst_ni)
  end else begin : g_no_dirty
    always_comb begin
      for (int unsigned s = 0; s < Sets; s++) begin
        dirty_q[s] = '0;
      end
    end
    assign ev_req_o   = 1'b0;
    assign ev_line_o  = '0;
    assign ev_way_o   = 1'b0;
    assign vd_valid_o = '0;
    assign vd_dirty_o = '0;
    logic unused_wb_in;
    assign unused_wb_in = ^{up_linv_i, ev_take_i, vd_line_i};
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  `IDSCP_ASSERT(a_one_write, !(up_gnt_o && wr_gnt_o), clk_i, rst_ni)
  `IDSCP_ASSERT(a_inj_with_write, (dinj_take || tinj_take) |-> (up_gnt_o || wr_gnt_o), clk_i,
                rst_ni)
  `IDSCP_ASSERT(a_inv_with_write, up_inv_i |-> !up_valid_i, clk_i, rst_ni)
  // A victim is written back before its way is refilled: a fill never replaces a dirty way.
  `IDSCP_ASSERT(a_no_dirty_victim, wr_gnt_o |-> !victim_dirty, clk_i, rst_ni)
  `IDSCP_ASSERT_ONEHOT0(a_hit_onehot, way_hit, clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(a_hit_known, m_hit_o, clk_i, rst_ni)
  // No lookup or store update reaches the RAMs while one is under self-test (with the control
  // core held by the boot hold no compute hart runs).
  if (Cfg.mbist) begin : g_bist_checks
    `IDSCP_ASSERT_IMPLY(a_no_access_bist, bist_fence, !rd_valid_i && !up_gnt_o, clk_i, rst_ni)
  end

endmodule
