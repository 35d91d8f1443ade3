// idscp_tcm_arb: per-RAM arbiter of the TCM subsystem.
// Fixed priority (index 0 highest) with a wait counter per requester selected by CntMask. A
// counter counts the cycles its requester requests and is not granted (saturating) and is 0 after
// any cycle in which the requester is granted or does not request. A requester whose counter has
// reached limit_i is starved: starved requesters win over all others, the lowest starved index
// first. block_i (RAM busy or not initialised) suppresses every grant; waiting counts on.
// Latency: combinational grant from req_i and flops (the starved flags are registered so that the
// limit compare is not on the grant path). One grant per cycle at most.
`include "idscp_assert.svh"

module idscp_tcm_arb #(
    parameter int unsigned N = 6,
    parameter logic [N-1:0] CntMask = '1,
    parameter int unsigned CntW = 8
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    // Requests and grant
    input  logic [   N-1:0] req_i,
    input  logic            block_i,
    output logic [   N-1:0] gnt_o,
    // Anti-starvation limit
    input  logic [CntW-1:0] limit_i
);

  `IDSCP_STATIC_ASSERT(gen_n_check, N >= 1, "at least one requester")
  `IDSCP_STATIC_ASSERT(gen_cntw_check, CntW >= 2, "counter width")

  logic [N-1:0][CntW-1:0] cnt_q;
  logic [N-1:0][CntW-1:0] cnt_d;
  logic [N-1:0] starved_q;
  logic [N-1:0] starved_d;
  logic [N-1:0] starved_req;
  logic [N-1:0] waiting;

  // Lowest set bit of a vector, one-hot.
  function automatic logic [N-1:0] first_set(logic [N-1:0] vec);
    logic [N-1:0] onehot;
    logic found;
    onehot = '0;
    found  = 1'b0;
    for (int unsigned i = 0; i < N; i++) begin
      if (vec[i] && !found) begin
        onehot[i] = 1'b1;
        found = 1'b1;
      end
    end
    return onehot;
  endfunction

  assign starved_req = req_i & starved_q & CntMask;

  always_comb begin
    gnt_o = '0;
    if (!block_i) begin
      if (|starved_req) begin
        gnt_o = first_set(starved_req);
      end else begin
        gnt_o = first_set(req_i);
      end
    end
  end

  assign waiting = req_i & ~gnt_o;

  // Wait counters: saturating count of the cycles a requester waits.
  always_comb begin
    cnt_d = '0;
    starved_d = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (CntMask[i] && waiting[i]) begin
        cnt_d[i] = (&cnt_q[i]) ? cnt_q[i] : cnt_q[i] + 1'b1;
        starved_d[i] = (cnt_d[i] >= limit_i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_q <= '0;
      starved_q <= '0;
    end else begin
      cnt_q <= cnt_d;
      starved_q <= starved_d;
    end
  end

  `IDSCP_ASSERT_ONEHOT0(a_gnt_onehot0, gnt_o, clk_i, rst_ni)
  `IDSCP_ASSERT(a_gnt_requested, (gnt_o & ~req_i) == '0, clk_i, rst_ni)
  `IDSCP_ASSERT_IMPLY(a_gnt_blocked, block_i, gnt_o == '0, clk_i, rst_ni)
  `IDSCP_ASSERT_IMPLY(a_gnt_work_conserving, !block_i && (req_i != '0), gnt_o != '0, clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(a_gnt_known, gnt_o, clk_i, rst_ni)

endmodule
