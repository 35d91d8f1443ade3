// idscp_tcm_err_merge: merges the SECDED events of the two DTCM banks into one event per cycle.
// Inputs are the banks' combinational events of the cycle after a grant; the output is a flop,
// valid in the cycle after the inputs (grant + 2). Candidates are the waiting event and the two new
// ones, ranked by severity (uncorrected first), then age (the waiting one), then bank 0. The
// first is output, the second waits in a one-entry slot, a third is dropped. A single
// uncorrectable event is never delayed by corrected ones.
`include "idscp_assert.svh"

module idscp_tcm_err_merge (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // Events of bank 0 and bank 1
    input  idscp_pkg::err_event_t [1:0] ev_i,
    // Merged event
    output idscp_pkg::err_event_t       ev_o
);

  import idscp_pkg::*;

  localparam int unsigned NumCand = 3;

  err_event_t [NumCand-1:0] cand;
  err_event_t pend_q;
  err_event_t pend_d;
  err_event_t out_q;
  err_event_t out_d;
  logic [NumCand-1:0] urgent;
  logic [NumCand-1:0] first;
  logic [NumCand-1:0] rest;
  logic [NumCand-1:0] second;
  logic dropped;

  // Lowest set bit, one-hot, of the urgent candidates if any, else of all valid ones.
  function automatic logic [NumCand-1:0] pick(logic [NumCand-1:0] valid, logic [NumCand-1:0] hi);
    logic [NumCand-1:0] pool;
    logic [NumCand-1:0] onehot;
    logic found;
    pool   = ((valid & hi) != '0) ? (valid & hi) : valid;
    onehot = '0;
    found  = 1'b0;
    for (int unsigned i = 0; i < NumCand; i++) begin
      if (pool[i] && !found) begin
        onehot[i] = 1'b1;
        found = 1'b1;
      end
    end
    return onehot;
  endfunction

  assign cand[0] = pend_q;
  assign cand[1] = ev_i[0];
  assign cand[2] = ev_i[1];

  always_comb begin
    for (int unsigned i = 0; i < NumCand; i++) begin
      urgent[i] = cand[i].sev != SEV_CORRECTED;
    end
  end

  always_comb begin
    logic [NumCand-1:0] valid;
    for (int unsigned i = 0; i < NumCand; i++) begin
      valid[i] = cand[i].valid;
    end
    first = pick(valid, urgent);
    rest = valid & ~first;
    second = pick(rest, urgent);
    dropped = (rest & ~second) != '0;
  end

  always_comb begin
    out_d  = '0;
    pend_d = '0;
    for (int unsigned i = 0; i < NumCand; i++) begin
      if (first[i]) begin
        out_d = cand[i];
      end
      if (second[i]) begin
        pend_d = cand[i];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q  <= '0;
      pend_q <= '0;
    end else begin
      out_q  <= out_d;
      pend_q <= pend_d;
    end
  end

  assign ev_o = out_q;

  `IDSCP_ASSERT_ONEHOT0(a_first_onehot0, first, clk_i, rst_ni)
  `IDSCP_ASSERT_ONEHOT0(a_second_onehot0, second, clk_i, rst_ni)
  `IDSCP_ASSERT_IMPLY(a_no_drop_single, !(ev_i[0].valid && ev_i[1].valid), !dropped, clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(a_out_known, out_q.valid, clk_i, rst_ni)

endmodule
