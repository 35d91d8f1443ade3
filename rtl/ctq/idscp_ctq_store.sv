// idscp_ctq_store: entry storage of the context transfer queue.
// Function: Cfg.ctq_entries words, each a triplicated register written by the push that targets
// it (wr_en_i with wr_idx_i). For every compute hart the two read multiplexers of its hit-path
// view: word0_o = entry at the hart's read pointer, word1_o = entry at read pointer + 1 (modulo
// the entry count).
// Latency: a word written in cycle t is read in cycle t + 1; the reads are combinational from the
// voted entries. No handshake.
`include "idscp_assert.svh"

module idscp_ctq_store #(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain,
    localparam int unsigned N = Cfg.num_cmp_harts,
    localparam int unsigned IdxW = $clog2(Cfg.ctq_entries)
) (
    // Clock and reset
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    // Write port: one push per cycle
    input  logic                                  wr_en_i,
    input  logic             [IdxW-1:0]           wr_idx_i,
    input  idscp_pkg::word_t                      wr_data_i,
    // Read pointers and the two next words of each compute hart (index hart id - 1)
    input  logic             [   N-1:0][IdxW-1:0] rd_idx_i,
    output idscp_pkg::word_t [   N-1:0]           word0_o,
    output idscp_pkg::word_t [   N-1:0]           word1_o,
    // Voter disagreement of any entry in this cycle
    output logic                                  err_o
);

  import idscp_pkg::*;

  localparam int unsigned E = Cfg.ctq_entries;

  `IDSCP_STATIC_ASSERT(gen_cfg_check, idscp_cfg_pkg::cfg_check(Cfg), "illegal configuration")

  word_t [E-1:0] entry_q;
  logic  [E-1:0] entry_en;
  logic  [E-1:0] entry_err;

  // Entries: datapath registers, loaded only by the push that writes them.
  for (genvar i = 0; i < E; i++) begin : gen_entry
    assign entry_en[i] = wr_en_i && (wr_idx_i == IdxW'(i));

    idscp_tmr_reg #(
        .Width(XLen)
    ) u_entry (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (entry_en[i]),
        .d_i   (wr_data_i),
        .q_o   (entry_q[i]),
        .err_o (entry_err[i])
    );
  end

  // Hit-path read multiplexers: the read pointer and its successor (wraps modulo E, a power of
  // two), one E:1 multiplexer each.
  for (genvar h = 0; h < N; h++) begin : gen_read
    logic [IdxW-1:0] rd_next_idx;

    assign rd_next_idx = rd_idx_i[h] + 1'b1;
    assign word0_o[h]  = entry_q[rd_idx_i[h]];
    assign word1_o[h]  = entry_q[rd_next_idx];
  end

  assign err_o = |entry_err;

  `IDSCP_ASSERT_ONEHOT0(a_one_entry_written, entry_en, clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(a_wr_en_known, wr_en_i, clk_i, rst_ni)

endmodule
