// idscp_dc_array: tag and data arrays of the data cache with the M-stage tag compare.
// Function: per way one tag RAM (tag + even parity) and one data RAM holding a whole line as
// eight SECDED (39,32) words, so that a line fill writes in one cycle. Valid bits are flops (reset
// and invalidate-all in one cycle). In X either a lookup reads both ways at the set of rd_addr_i or
// a fill writes one line (never both; the caller arbitrates). In M the tags are compared: hit,
// way, and the addressed 39-bit word of the hit way. A tag with bad parity never hits; its way is
// invalidated and m_tag_err_o reports it. Victim of a fill: an invalid way, else round-robin.
// Latency: lookup result in the cycle after the read (M), from the RAM outputs through the tag
// compare and the way/word multiplexers.
`include "idscp_assert.svh"

module idscp_dc_array #(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain
) (
    // Clock and reset
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    // X: lookup read
    input  logic                                                   rd_valid_i,
    input  idscp_pkg::addr_t                                       rd_addr_i,
    // X: line fill write
    input  logic                                                   wr_valid_i,
    input  idscp_dc_pkg::line_addr_t                               wr_line_i,
    input  logic                     [idscp_dc_pkg::LineCodeW-1:0] wr_data_i,
    // M: lookup result of the previous cycle's read
    output logic                                                   m_hit_o,
    output logic                                                   m_way_o,
    output logic                     [    idscp_dc_pkg::CodeW-1:0] m_word_o,
    output logic                                                   m_tag_err_o,
    // Invalidation: whole cache, one set (all ways), one line in a given way
    input  logic                                                   inv_all_i,
    input  logic                                                   inv_set_valid_i,
    input  idscp_dc_pkg::line_addr_t                               inv_set_line_i,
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
  localparam int unsigned TagW = LineAddrW - IdxW;
  localparam int unsigned TagRamW = TagW + 1;  // tag and its parity bit

  typedef logic [IdxW-1:0] idx_t;
  typedef logic [TagW-1:0] tag_t;

  // ---------------------------------------------------------------------------------------------
  // X: RAM access
  // ---------------------------------------------------------------------------------------------
  idx_t                 rd_idx;
  idx_t                 wr_idx;
  tag_t                 wr_tag;
  logic                 wr_tag_par;
  logic [     Ways-1:0] valid_q    [Sets];
  logic [     Ways-1:0] valid_d    [Sets];
  logic                 rr_way_q;
  logic                 victim;
  logic [     Ways-1:0] ram_req;
  logic [     Ways-1:0] ram_we;
  logic [  TagRamW-1:0] tag_rdata  [Ways];
  logic [LineCodeW-1:0] data_rdata [Ways];

  assign rd_idx = rd_addr_i[LineOffW+:IdxW];
  assign wr_idx = wr_line_i[IdxW-1:0];
  assign wr_tag = wr_line_i[LineAddrW-1:IdxW];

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

  for (genvar w = 0; w < Ways; w++) begin : g_way
    logic sel;
    assign sel = (Ways == 1) || (victim == w[0]);
    assign ram_req[w] = rd_valid_i || (wr_valid_i && sel);
    assign ram_we[w] = wr_valid_i && sel;

    idscp_ram_1p #(
        .Width(TagRamW),
        .Depth(Sets)
    ) u_tag_ram (
        .clk_i  (clk_i),
        .req_i  (ram_req[w]),
        .we_i   (ram_we[w]),
        .addr_i (wr_valid_i ? wr_idx : rd_idx),
        .wdata_i({wr_tag_par, wr_tag}),
        .rdata_o(tag_rdata[w])
    );

    idscp_ram_1p #(
        .Width(LineCodeW),
        .Depth(Sets)
    ) u_data_ram (
        .clk_i  (clk_i),
        .req_i  (ram_req[w]),
        .we_i   (ram_we[w]),
        .addr_i (wr_valid_i ? wr_idx : rd_idx),
        .wdata_i(wr_data_i),
        .rdata_o(data_rdata[w])
    );
  end

  // ---------------------------------------------------------------------------------------------
  // M: tag compare and word select
  // ---------------------------------------------------------------------------------------------
  logic             m_lookup_q;
  idx_t             m_idx_q;
  tag_t             m_tag_q;
  logic [      2:0] m_word_sel_q;
  logic [ Ways-1:0] way_hit;
  logic [ Ways-1:0] way_perr;
  logic [CodeW-1:0] way_word     [Ways];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_lookup_q <= 1'b0;
    end else begin
      m_lookup_q <= rd_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_valid_i) begin
      m_idx_q <= rd_idx;
      m_tag_q <= rd_addr_i[AddrW-1:LineOffW+IdxW];
      m_word_sel_q <= rd_addr_i[4:2];
    end
  end

  for (genvar w = 0; w < Ways; w++) begin : g_cmp
    logic par;
    idscp_parity #(
        .Width(TagRamW)
    ) u_rd_parity (
        .data_i  (tag_rdata[w]),
        .parity_o(par)
    );
    assign way_perr[w] = m_lookup_q && valid_q[m_idx_q][w] && par;
    assign way_hit[w] = m_lookup_q && valid_q[m_idx_q][w] && !par
                        && (tag_rdata[w][TagW-1:0] == m_tag_q);
    assign way_word[w] = data_rdata[w][m_word_sel_q*CodeW+:CodeW];
  end

  assign m_hit_o = |way_hit;
  assign m_way_o = (Ways > 1) ? way_hit[Ways-1] : 1'b0;
  assign m_word_o = way_word[(Ways>1)?way_hit[Ways-1] : 1'b0];
  assign m_tag_err_o = |way_perr;

  // ---------------------------------------------------------------------------------------------
  // Valid bits and the round-robin victim pointer
  // ---------------------------------------------------------------------------------------------
  idx_t inv_set_idx;
  idx_t inv_way_idx;
  assign inv_set_idx = inv_set_line_i[IdxW-1:0];
  assign inv_way_idx = inv_way_line_i[IdxW-1:0];

  // Clears first (store acknowledge, ECC and parity errors), then the fill's set: the filled line
  // is never the one being cleared (the MSHR drops a line that a store acknowledge hits).
  always_comb begin
    for (int unsigned s = 0; s < Sets; s++) begin
      valid_d[s] = valid_q[s];
    end
    for (int unsigned w = 0; w < Ways; w++) begin
      if (way_perr[w]) begin
        valid_d[m_idx_q][w] = 1'b0;
      end
    end
    if (inv_way_valid_i) begin
      valid_d[inv_way_idx][(Ways>1)?inv_way_i : 1'b0] = 1'b0;
    end
    if (inv_set_valid_i) begin
      valid_d[inv_set_idx] = '0;
    end
    if (wr_valid_i) begin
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
      if (wr_valid_i) begin
        rr_way_q <= !rr_way_q;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  `IDSCP_ASSERT(a_rd_wr_exclusive, !(rd_valid_i && wr_valid_i), clk_i, rst_ni)
  `IDSCP_ASSERT_ONEHOT0(a_hit_onehot, way_hit, clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(a_hit_known, m_hit_o, clk_i, rst_ni)

endmodule
