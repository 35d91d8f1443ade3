// idscp_dc_array: tag and data arrays of the data cache, banked by set parity, with the M-stage
// tag compare and the next-line check.
// Function: per way and per bank (even and odd sets) one tag RAM (tag + even parity) and one data
// RAM holding a whole line as eight SECDED (39,32) words. Valid bits are flops; up_inv_i clears
// the store update's way (double-bit error found by the update). In X the primary
// lookup (rd_*) reads tag and data of its bank; the other bank serves, in this order, a store
// update write (data row of one way), a line fill write (tag and data of the victim way), or the
// next-line check (tags of line + 1, or line + 3 with rd_far_i, the prefetch target). A write
// to the primary lookup's bank waits (gnt low).
// In M: hit, way, the addressed 39-bit word and the whole row of the hit way; a tag with bad
// parity never hits, its way is invalidated and m_tag_err_o reports it; m_next_present_o says
// whether the target is cached (or has a tag parity error), valid when m_next_valid_o.
// Latency: lookup result in the cycle after the read (M); writes take effect at the clock edge.
`include "idscp_assert.svh"

module idscp_dc_array #(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain
) (
    // Clock and reset
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    // X: primary lookup read
    input  logic                                                   rd_valid_i,
    input  idscp_pkg::addr_t                                       rd_addr_i,
    input  logic                                                   rd_far_i,
    // X: line fill write (victim way)
    input  logic                                                   wr_valid_i,
    input  idscp_dc_pkg::line_addr_t                               wr_line_i,
    input  logic                     [idscp_dc_pkg::LineCodeW-1:0] wr_data_i,
    output logic                                                   wr_gnt_o,
    // X: store update write (data row of a given way)
    input  logic                                                   up_valid_i,
    input  idscp_dc_pkg::line_addr_t                               up_line_i,
    input  logic                                                   up_way_i,
    input  logic                     [idscp_dc_pkg::LineCodeW-1:0] up_data_i,
    output logic                                                   up_gnt_o,
    input  logic                                                   up_inv_i,
    // M: lookup result of the previous cycle's read
    output logic                                                   m_hit_o,
    output logic                                                   m_way_o,
    output logic                     [    idscp_dc_pkg::CodeW-1:0] m_word_o,
    output logic                     [idscp_dc_pkg::LineCodeW-1:0] m_row_o,
    output logic                                                   m_tag_err_o,
    output logic                                                   m_next_valid_o,
    output logic                                                   m_next_present_o,
    output idscp_dc_pkg::line_addr_t                               m_next_line_o,
    output logic                                                   m_far_o,
    // Invalidation: whole cache, one line in a given way
    input  logic                                                   inv_all_i,
    input  logic                                                   inv_way_valid_i,
    input  idscp_dc_pkg::line_addr_t                               inv_way_line_i,
    input  logic                                                   inv_way_i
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
  localparam int unsigned TagRamW = TagW + 1;  // tag and its parity bit

  typedef logic [IdxW-1:0] idx_t;
  typedef logic [RowW-1:0] row_t;
  typedef logic [TagW-1:0] tag_t;

  // ---------------------------------------------------------------------------------------------
  // X: bank arbitration
  // ---------------------------------------------------------------------------------------------
  idx_t            rd_idx;
  row_t            rd_row;
  logic            rd_bank;
  logic [     1:0] nx_step;  // row distance to the checked line
  row_t            nx_row;  // row of the checked line in the other bank
  idx_t            wr_idx;
  logic            wr_bank;
  tag_t            wr_tag;
  logic            wr_tag_par;
  idx_t            up_idx;
  logic            up_bank;
  logic            nx_chk;
  logic [Ways-1:0] valid_q                                              [Sets];
  logic [Ways-1:0] valid_d                                              [Sets];
  logic            rr_way_q;
  logic            victim;

  assign rd_idx = rd_addr_i[LineOffW+:IdxW];
  assign rd_bank = rd_idx[0];
  assign rd_row = rd_idx[IdxW-1:1];
  // The checked line is line + 1, or line + 3 with rd_far_i; both are in the other bank. Line + 1
  // of an even set is in the same row of the odd bank, of an odd set in the next row of the even
  // bank; line + 3 one row further (the last sets wrap to row 0). A RowW-bit increment by 0..2
  // after the address adder.
  assign nx_step = {1'b0, rd_far_i} + {1'b0, rd_bank};
  assign nx_row = rd_row + row_t'(nx_step);
  assign wr_idx = wr_line_i[IdxW-1:0];
  assign wr_bank = wr_idx[0];
  assign wr_tag = wr_line_i[LineAddrW-1:IdxW];
  assign up_idx = up_line_i[IdxW-1:0];
  assign up_bank = up_idx[0];

  // A write waits while the primary lookup uses its bank; the store update write goes first.
  assign up_gnt_o = up_valid_i && !(rd_valid_i && (rd_bank == up_bank));
  assign wr_gnt_o = wr_valid_i && !(rd_valid_i && (rd_bank == wr_bank))
                    && !(up_gnt_o && (up_bank == wr_bank));
  // The next-line check uses the other bank only if no write takes it.
  assign nx_chk = rd_valid_i && !(up_gnt_o && (up_bank != rd_bank))
                  && !(wr_gnt_o && (wr_bank != rd_bank));

  idscp_parity #(
      .Width(TagW)
  ) u_wr_parity (
      .data_i  (wr_tag),
      .parity_o(wr_tag_par)
  );

  // Victim: the first invalid way of the set, else the round-robin way.
  always_comb begin
    victim = 1'b0;
    if (Ways > 1) begin
      if (!valid_q[wr_idx][0]) begin
        victim = 1'b0;
      end else if (!valid_q[wr_idx][Ways-1]) begin
        victim = 1'b1;
      end else begin
        victim = rr_way_q;
      end
    end
  end

  logic [  TagRamW-1:0] tag_rdata [Banks][Ways];
  logic [LineCodeW-1:0] data_rdata[Banks][Ways];

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    logic prim;  // primary lookup in this bank
    logic fill;  // fill write in this bank
    logic upd;  // store update write in this bank
    logic chk;  // next-line check in this bank
    row_t row;

    assign prim = rd_valid_i && (rd_bank == b[0]);
    assign fill = wr_gnt_o && (wr_bank == b[0]);
    assign upd  = up_gnt_o && (up_bank == b[0]);
    assign chk  = nx_chk && (rd_bank != b[0]);

    always_comb begin
      row = rd_row;
      if (upd) begin
        row = up_idx[IdxW-1:1];
      end else if (fill) begin
        row = wr_idx[IdxW-1:1];
      end else if (chk) begin
        row = nx_row;
      end
    end

    for (genvar w = 0; w < Ways; w++) begin : g_way
      logic vsel;  // victim way of the fill
      logic usel;  // way of the store update
      logic tag_req;
      logic tag_we;
      logic data_req;
      logic data_we;

      assign vsel = (Ways == 1) || (victim == w[0]);
      assign usel = (Ways == 1) || (up_way_i == w[0]);
      assign tag_we = fill && vsel;
      assign tag_req = prim || chk || tag_we;
      assign data_we = (fill && vsel) || (upd && usel);
      assign data_req = prim || data_we;

      idscp_ram_1p #(
          .Width(TagRamW),
          .Depth(Rows)
      ) u_tag_ram (
          .clk_i  (clk_i),
          .req_i  (tag_req),
          .we_i   (tag_we),
          .addr_i (row),
          .wdata_i({wr_tag_par, wr_tag}),
          .rdata_o(tag_rdata[b][w])
      );

      idscp_ram_1p #(
          .Width(LineCodeW),
          .Depth(Rows)
      ) u_data_ram (
          .clk_i  (clk_i),
          .req_i  (data_req),
          .we_i   (data_we),
          .addr_i (row),
          .wdata_i(upd ? up_data_i : wr_data_i),
          .rdata_o(data_rdata[b][w])
      );
    end
  end

  // ---------------------------------------------------------------------------------------------
  // M: tag compare, word select, next-line check
  // ---------------------------------------------------------------------------------------------
  logic                  m_lookup_q;
  logic                  m_next_q;
  line_addr_t            m_line_q;
  logic       [     2:0] m_word_sel_q;
  logic                  m_far_q;
  line_addr_t            m_next_line;
  idx_t                  m_idx;
  idx_t                  m_next_idx;
  logic                  m_bank;
  logic       [Ways-1:0] way_hit;
  logic       [Ways-1:0] way_perr;
  logic       [Ways-1:0] next_hit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_lookup_q <= 1'b0;
      m_next_q   <= 1'b0;
    end else begin
      m_lookup_q <= rd_valid_i;
      m_next_q   <= nx_chk;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_valid_i) begin
      m_line_q <= rd_addr_i[AddrW-1:LineOffW];
      m_word_sel_q <= rd_addr_i[4:2];
      m_far_q <= rd_far_i;
    end
  end

  // The incremented line runs from flops, in parallel with the RAM access.
  assign m_next_line = m_line_q + (m_far_q ? LineAddrW'(3) : LineAddrW'(1));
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
    assign way_perr[w] = m_lookup_q && valid_q[m_idx][w] && par;
    assign way_hit[w] = m_lookup_q && valid_q[m_idx][w] && !par
                        && (prim_tag[TagW-1:0] == m_line_q[LineAddrW-1:IdxW]);
    // A bad tag counts as present: no prefetch next to a line that the next lookup repairs.
    assign next_hit[w] = m_next_q && valid_q[m_next_idx][w]
                         && (next_par || (next_tag[TagW-1:0] == m_next_line[LineAddrW-1:IdxW]));
  end

  logic [LineCodeW-1:0] hit_row;
  logic                 hit_way;
  assign hit_way = (Ways > 1) ? way_hit[Ways-1] : 1'b0;
  assign hit_row = m_bank ? data_rdata[1][hit_way] : data_rdata[0][hit_way];

  assign m_hit_o = |way_hit;
  assign m_way_o = hit_way;
  assign m_row_o = hit_row;
  assign m_word_o = hit_row[m_word_sel_q*CodeW+:CodeW];
  assign m_tag_err_o = |way_perr;
  assign m_next_valid_o = m_next_q;
  assign m_next_present_o = |next_hit;
  assign m_next_line_o = m_next_line;
  assign m_far_o = m_far_q;

  // ---------------------------------------------------------------------------------------------
  // Valid bits and the round-robin victim pointer
  // ---------------------------------------------------------------------------------------------
  idx_t inv_way_idx;
  assign inv_way_idx = inv_way_line_i[IdxW-1:0];

  // Clears first (ECC and parity errors), then the fill's set: a filled line is never the one
  // being cleared (a cleared line was a hit, so no fill of it is in flight).
  always_comb begin
    for (int unsigned s = 0; s < Sets; s++) begin
      valid_d[s] = valid_q[s];
    end
    for (int unsigned w = 0; w < Ways; w++) begin
      if (way_perr[w]) begin
        valid_d[m_idx][w] = 1'b0;
      end
    end
    if (inv_way_valid_i) begin
      valid_d[inv_way_idx][(Ways>1)?inv_way_i : 1'b0] = 1'b0;
    end
    if (up_inv_i) begin
      valid_d[up_idx][(Ways>1)?up_way_i : 1'b0] = 1'b0;
    end
    if (wr_gnt_o) begin
      valid_d[wr_idx][(Ways>1)?victim : 1'b0] = 1'b1;
    end
    if (inv_all_i) begin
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

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  `IDSCP_ASSERT(a_wr_bank_free, wr_gnt_o |-> !(rd_valid_i && (rd_bank == wr_bank)), clk_i, rst_ni)
  `IDSCP_ASSERT(a_up_bank_free, up_gnt_o |-> !(rd_valid_i && (rd_bank == up_bank)), clk_i, rst_ni)
  `IDSCP_ASSERT(a_writes_banks, (wr_gnt_o && up_gnt_o) |-> (wr_bank != up_bank), clk_i, rst_ni)
  `IDSCP_ASSERT_ONEHOT0(a_hit_onehot, way_hit, clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(a_hit_known, m_hit_o, clk_i, rst_ni)

endmodule
