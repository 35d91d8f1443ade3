// tb_common_arb: unit test of idscp_prio_arb, idscp_rr_arb and idscp_starve_arb.
// Inputs change at the falling edge; grants are compared with reference models after the
// combinational settle and the models advance at the rising edge. Requesters hold their request
// until granted with advance (and sometimes drop it), advance models random back-pressure, and
// an asynchronous reset hits the middle of the traffic.
//   prio:   grant = lowest-index request.
//   rr:     grant = first request at or after the pointer; the pointer moves past a consumed
//           grant. Every requester that keeps requesting is served within N consumed grants.
//   starve: per-requester wait counters (saturating at the limit, cleared when served or idle);
//           starved requesters first, lowest index first. Under constant high-priority traffic a
//           low requester is granted within limit + N cycles.
`include "idscp_tb_cfg.svh"

module tb_common_arb;

  localparam int unsigned N = 5;
  localparam int unsigned IdxW = $clog2(N);
  localparam int unsigned SN = 4;
  localparam int unsigned SIdxW = $clog2(SN);
  localparam int unsigned CntW = 4;
  localparam int unsigned RandomCycles = 4000;
  localparam int unsigned BoundCycles = 400;
  localparam int unsigned MaxCycles = 2 * RandomCycles + 8 * BoundCycles + 1000;

  logic                    clk;
  logic                    rst_n;
  int unsigned             cycle;

  logic        [    N-1:0] req;
  logic                    advance;
  logic        [    N-1:0] p_gnt;
  logic        [ IdxW-1:0] p_idx;
  logic        [    N-1:0] r_gnt;
  logic        [ IdxW-1:0] r_idx;
  logic        [   SN-1:0] s_req;
  logic        [ CntW-1:0] s_limit;
  logic                    s_advance;
  logic        [   SN-1:0] s_gnt;
  logic        [SIdxW-1:0] s_idx;

  // Reference model state
  int unsigned             rr_ptr;
  int unsigned             rr_wait     [ N];
  int unsigned             st_cnt      [SN];
  int unsigned             st_wait     [SN];
  int unsigned             st_max_wait;

  idscp_prio_arb #(
      .N(N)
  ) u_prio (
      .req_i    (req),
      .gnt_o    (p_gnt),
      .gnt_idx_o(p_idx)
  );

  idscp_rr_arb #(
      .N(N)
  ) u_rr (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .req_i    (req),
      .advance_i(advance),
      .gnt_o    (r_gnt),
      .gnt_idx_o(r_idx)
  );

  idscp_starve_arb #(
      .N   (SN),
      .CntW(CntW)
  ) u_starve (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .req_i    (s_req),
      .limit_i  (s_limit),
      .advance_i(s_advance),
      .gnt_o    (s_gnt),
      .gnt_idx_o(s_idx)
  );

  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  function automatic void fail(input string msg);
    $display("TEST FAILED: %s (cycle %0d)", msg, cycle);
    $fatal(1, "tb_common_arb: %s", msg);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) fail("watchdog: cycle limit reached");
  end

  function automatic int lowest(input logic [31:0] v, input int unsigned n);
    for (int unsigned i = 0; i < n; i++) begin
      if (v[i]) return i;
    end
    return -1;
  endfunction

  function automatic int rr_expect();
    for (int unsigned k = 0; k < N; k++) begin
      int unsigned i;
      i = (rr_ptr + k) % N;
      if (req[i]) return i;
    end
    return -1;
  endfunction

  function automatic int st_expect();
    logic [31:0] starved;
    starved = '0;
    for (int unsigned i = 1; i < SN; i++) starved[i] = s_req[i] && (st_cnt[i] >= s_limit);
    if (starved != 0) return lowest(starved, SN);
    return lowest(32'(s_req), SN);
  endfunction

  function automatic void check_grant(input string name, input logic [31:0] gnt,
                                      input int unsigned idx, input int exp);
    if (exp < 0) begin
      if (gnt != 0) fail($sformatf("%s: grant %b without request", name, gnt));
    end else begin
      if (gnt != (32'(1) << exp)) fail($sformatf("%s: grant %b, expected %0d", name, gnt, exp));
      if (idx != exp) fail($sformatf("%s: index %0d, expected %0d", name, idx, exp));
    end
  endfunction

  task automatic reset_models();
    rr_ptr = 0;
    for (int unsigned i = 0; i < N; i++) rr_wait[i] = 0;
    for (int unsigned i = 0; i < SN; i++) begin
      st_cnt[i]  = 0;
      st_wait[i] = 0;
    end
  endtask

  // One cycle: check the settled grants, then advance the models over the rising edge.
  task automatic cycle_check(input bit check_rr_fairness);
    int pe;
    int re;
    int se;
    #0.1;
    pe = lowest(32'(req), N);
    re = rr_expect();
    se = st_expect();
    check_grant("prio", 32'(p_gnt), 32'(p_idx), pe);
    check_grant("rr", 32'(r_gnt), 32'(r_idx), re);
    check_grant("starve", 32'(s_gnt), 32'(s_idx), se);
    // Round robin: pointer and fairness (consumed grants waited while requesting).
    if (advance && (re >= 0)) begin
      for (int unsigned i = 0; i < N; i++) begin
        if (i == re) rr_wait[i] = 0;
        else if (req[i]) rr_wait[i]++;
        else rr_wait[i] = 0;
        if (check_rr_fairness && (rr_wait[i] >= N)) fail($sformatf("rr: requester %0d starved", i));
      end
      rr_ptr = (re + 1) % N;
    end
    // Starvation counters.
    for (int unsigned i = 1; i < SN; i++) begin
      if (s_req[i] && !((se == i) && s_advance)) begin
        st_cnt[i] = (st_cnt[i] >= s_limit) ? s_limit : st_cnt[i] + 1;
        st_wait[i]++;
        if (st_wait[i] > st_max_wait) st_max_wait = st_wait[i];
      end else begin
        st_cnt[i]  = 0;
        st_wait[i] = 0;
      end
    end
    @(posedge clk);
  endtask

  // Requesters hold their request until served, then request again at random.
  task automatic random_traffic(input int unsigned cycles, input int unsigned adv_pct);
    for (int unsigned n = 0; n < cycles; n++) begin
      @(negedge clk);
      for (int unsigned i = 0; i < N; i++) begin
        if (!req[i] || (($urandom % 100) < 3)) req[i] = ($urandom % 100) < 50;
        else if (advance && (r_gnt[i] || p_gnt[i])) req[i] = ($urandom % 100) < 50;
      end
      advance = ($urandom % 100) < adv_pct;
      for (int unsigned i = 0; i < SN; i++) begin
        if (!s_req[i] || (($urandom % 100) < 3)) s_req[i] = ($urandom % 100) < 50;
        else if (s_advance && s_gnt[i]) s_req[i] = ($urandom % 100) < 50;
      end
      s_advance = ($urandom % 100) < adv_pct;
      if (n % 500 == 0) s_limit = CntW'($urandom);
      cycle_check(1'b0);
    end
  endtask

  // Constant requests from everybody, grants always consumed.
  task automatic bound_phase(input int unsigned limit);
    // Idle cycle first: every wait counter starts from zero.
    @(negedge clk);
    s_req = '0;
    req   = '0;
    cycle_check(1'b0);
    st_max_wait = 0;
    for (int unsigned n = 0; n < BoundCycles; n++) begin
      @(negedge clk);
      s_limit   = CntW'(limit);
      s_req     = '1;
      s_advance = 1'b1;
      req       = '1;
      advance   = 1'b1;
      cycle_check(1'b1);
    end
    if (st_max_wait > limit + SN) begin
      fail($sformatf("starve: a requester waited %0d cycles with limit %0d", st_max_wait, limit));
    end
    $display("starve: limit %0d, longest wait %0d cycles", limit, st_max_wait);
  endtask

  initial begin
    cycle       = 0;
    st_max_wait = 0;
    rst_n       = 1'b0;
    req         = '0;
    advance     = 1'b0;
    s_req       = '0;
    s_limit     = 4'd3;
    s_advance   = 1'b0;
    reset_models();
    repeat (2) @(posedge clk);
    #0.3;
    rst_n = 1'b1;
    random_traffic(RandomCycles / 2, 70);
    // Asynchronous reset in the middle of traffic.
    #0.4;
    rst_n = 1'b0;
    reset_models();
    repeat (2) @(posedge clk);
    #0.3;
    rst_n = 1'b1;
    random_traffic(RandomCycles / 2, 40);
    // Anti-starvation bound for limits from N - 2 up; round-robin fairness with full load.
    bound_phase(SN - 2);
    bound_phase(5);
    bound_phase(9);
    bound_phase((1 << CntW) - 1);
    random_traffic(RandomCycles, 90);
    $display("TEST PASSED");
    $finish;
  end

endmodule
