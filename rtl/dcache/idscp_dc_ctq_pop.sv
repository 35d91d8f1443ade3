// idscp_dc_ctq_pop: M-stage read of the context queue's peek for a fast-page pop.
// Function: a load (any size) of the pop word of the fast page is a pop. It reads its hart's peek:
// word[0] and avail[0], or word[1] and avail[1] when the W stage holds a pop of the same hart
// answered from the peek (that pop commits in this cycle; if it is killed, the younger pop of the
// hart is killed by the same flush or restart). hit: the hart is a destination and the word is
// available (the load answers DONE in W); fault: the hart is not a destination (precise load
// access fault). Neither: the pop takes the fast-page bus after commit.
// Latency: combinational in M; every output only feeds the W register (no W-stage decision reads
// the peek without a flop in between).
`include "idscp_assert.svh"

module idscp_dc_ctq_pop #(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain,
    localparam int unsigned N = Cfg.num_cmp_harts,
    localparam int unsigned HIdxW = (N > 1) ? $clog2(N) : 1
) (
    // Clock and reset (assertions)
    input  logic                                clk_i,
    input  logic                                rst_ni,
    // M-stage request
    input  logic                                m_valid_i,
    input  logic                                m_fast_page_i,  // decoded fast-page access
    input  idscp_cmp_pkg::lsu_req_t             m_req_i,
    input  logic                    [HIdxW-1:0] m_hidx_i,
    // W stage: a pop answered from the peek, and its hart
    input  logic                                w_pop_hit_i,
    input  idscp_pkg::hart_id_t                 w_hart_i,
    // Context queue view of every hart
    input  idscp_pkg::ctq_peek_t    [    N-1:0] ctq_peek_i,
    // Result towards the W register
    output logic                                pop_o,
    output logic                                hit_o,
    output logic                                fault_o,
    output idscp_pkg::word_t                    word_o
);

  import idscp_pkg::*;
  import idscp_cmp_pkg::*;

  `IDSCP_STATIC_ASSERT(g_cfg_check, idscp_cfg_pkg::cfg_check(Cfg), "idscp_dc_ctq_pop: bad Cfg")

  localparam int unsigned WordOffW = FastPageBits - 2;
  localparam logic [WordOffW-1:0] PopWord = idscp_regmap_pkg::FP_CTQ_POP[FastPageBits-1:2];

  logic      second;
  ctq_peek_t peek;
  logic      avail;

  assign pop_o = m_fast_page_i && (m_req_i.op == LSU_LOAD)
                 && (m_req_i.addr[FastPageBits-1:2] == PopWord);
  assign second = w_pop_hit_i && (w_hart_i == m_req_i.hart);
  assign peek = ctq_peek_i[m_hidx_i];
  assign avail = second ? peek.avail[1] : peek.avail[0];
  assign word_o = second ? peek.word[1] : peek.word[0];
  assign hit_o = pop_o && peek.dest && avail;
  assign fault_o = pop_o && !peek.dest;

  // word[1] is only valid behind word[0]: a hart's view never shows avail[1] without avail[0].
  `IDSCP_ASSERT(a_avail_order, (m_valid_i && pop_o) |-> (!peek.avail[1] || peek.avail[0]), clk_i,
                rst_ni)
  `IDSCP_ASSERT(a_hit_fault_excl, !(hit_o && fault_o), clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(a_peek_known, (m_valid_i && pop_o) ? {peek.dest, avail} : 2'b00, clk_i,
                      rst_ni)

endmodule
