// idscp_rcv_sig: register-write signatures of one hart pair in redundant-thread mode (Cfg.rtm).
// Function: one signature register per hart (leading, trailing), cleared by the pair reset and
// stepped by each W-stage register write of its hart (idscp_rcv_pkg::rtm_sig_step); the leading
// hart's signature after its W record for the load value queue entry of that record; the
// trailing hart's signature for the M-stage compares with the signatures of the oldest and next
// entry, for the three candidates of the pair's checks (the oldest entry without a W record of
// the trailing hart in this cycle, the oldest and the next entry with one; the caller compares);
// the compare of the two signature registers for the caught-up point.
// Timing: the step is one XOR level after the W-stage write data, into the registers. The
// compares start from flops only: the trailing hart's register, stepped by its W write as its W
// flops give it (t_pw_*), stepped by the M instruction's write (m_*; per entry, whose value it
// may be) and the before or after form; the caller's 32-bit equality follows, and its select of
// one candidate at the edge.
`include "idscp_assert.svh"

module idscp_rcv_sig (
    // Clock and reset; the pair reset
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   clear_i,
    // W-stage register write of this cycle: of the leading hart, of the trailing hart
    input  logic                   l_we_i,
    input  logic                   t_we_i,
    input  logic             [4:0] w_rd_i,
    input  idscp_pkg::word_t       w_data_i,
    // The trailing hart's W-stage write as its W flops give it (when its W instruction retires)
    input  logic                   t_pw_we_i,
    input  idscp_pkg::word_t       t_pw_data_i,
    // The trailing hart's M-stage write, per candidate entry ([0] oldest, [1] next)
    input  logic             [4:0] m_rd_i,
    input  logic             [1:0] m_we_i,
    input  idscp_pkg::word_t [1:0] m_data_i,
    // The entries' forms ([0] oldest, [1] next; pre: the signature before the record, of an
    // interval mark)
    input  logic             [1:0] ent_pre_i,
    // The leading hart's signature after this cycle's W record and before it (its register)
    output idscp_pkg::word_t       l_sig_o,
    output idscp_pkg::word_t       l_sig_pre_o,
    // The trailing hart's signature to compare: [0] with the oldest entry, no trailing W record;
    // [1] with the oldest entry and [2] with the next entry, with the trailing W record
    output idscp_pkg::word_t [2:0] cand_o,
    // The two signature registers are equal
    output logic                   regs_eq_o
);

  import idscp_pkg::*;
  import idscp_rcv_pkg::*;

  word_t l_sig_q;
  word_t t_sig_q;
  word_t l_sig_d;
  word_t t_sig_d;

  assign l_sig_d = l_we_i ? rtm_sig_step(l_sig_q, w_rd_i, w_data_i) : l_sig_q;
  assign t_sig_d = t_we_i ? rtm_sig_step(t_sig_q, w_rd_i, w_data_i) : t_sig_q;

  // The signatures are state of the pair (cleared with its record numbers), so they are reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l_sig_q <= '0;
      t_sig_q <= '0;
    end else if (clear_i) begin
      l_sig_q <= '0;
      t_sig_q <= '0;
    end else begin
      l_sig_q <= l_sig_d;
      t_sig_q <= t_sig_d;
    end
  end

  assign l_sig_o = l_sig_d;
  assign l_sig_pre_o = l_sig_q;
  assign regs_eq_o = (l_sig_q == t_sig_q);

  // ------------------------------------------------------------------ M-stage compares
  // Base signatures before the M instruction: without and with the trailing hart's W write.
  word_t base0;
  word_t base1;
  assign base0 = t_sig_q;
  assign base1 = t_pw_we_i ? rtm_sig_step(t_sig_q, w_rd_i, t_pw_data_i) : t_sig_q;

  // The signature before the M instruction (interval mark) or after its write.
  function automatic word_t sig_cand(word_t base, logic pre, logic we, logic [4:0] rd, word_t v);
    return (pre || !we) ? base : rtm_sig_step(base, rd, v);
  endfunction

  assign cand_o[0] = sig_cand(base0, ent_pre_i[0], m_we_i[0], m_rd_i, m_data_i[0]);
  assign cand_o[1] = sig_cand(base1, ent_pre_i[0], m_we_i[0], m_rd_i, m_data_i[0]);
  assign cand_o[2] = sig_cand(base1, ent_pre_i[1], m_we_i[1], m_rd_i, m_data_i[1]);

  // One W write a cycle: the W stage holds one hart's instruction.
  `IDSCP_ASSERT(a_one_write, !(l_we_i && t_we_i), clk_i, rst_ni)

endmodule
