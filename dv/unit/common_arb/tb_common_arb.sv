// tb_common_arb: unit test of idscp_prio_arb, idscp_rr_arb and idscp_starve_arb.
// Inputs change at the falling edge; grants are compared with reference models after the
// combinational settle and the models advance at the rising edge. Requesters hold their request
// until granted with advance (and sometimes drop it), advance models random back-pressure, and
// an asynchronous reset hits the middle of the traffic.
//   prio:   grant = lowest-index request.
//   rr:     grant = first request at or after the pointer; the pointer moves past a consumed
//           grant. Every requester that keeps requesting is served within N consumed grants.
//   starve: two instances, 4 requesters with the default counter mask (1..3) and 6 requesters
//           with the mask of the TCM arbiters (2..4), random block. Model: a counted requester
//           counts its cycles requested and not granted with advance (saturating at 2^CntW - 1),
//           clearing when served or idle; its flag is set for the next cycle when the updated
//           count reaches the limit. Blocked: no grant; a flag set: the lowest flagged requester
//           only, when it requests; else the lowest request. With every requester requesting
//           from an idle cycle, a counted requester with m counted ones below waits exactly
//           L' + m cycles (L' = max(L, 1), L' >= m), requester 0 at most K cycles (K counted
//           requesters, L' >= K) and for ever when L' < K.
`include "idscp_tb_cfg.svh"

module tb_common_arb;

  localparam int unsigned N = 5;
  localparam int unsigned IdxW = $clog2(N);
  // Starvation arbiters: instance 0 (4 requesters, default mask), instance 1 (TCM shape).
  localparam int unsigned NumSt = 2;
  localparam int unsigned SN = 4;
  localparam int unsigned SIdxW = $clog2(SN);
  localparam int unsigned CntW = 4;
  localparam int unsigned MN = 6;
  localparam int unsigned MIdxW = $clog2(MN);
  localparam int unsigned MCntW = 8;
  localparam logic [MN-1:0] MMask = 6'b01_1100;
  localparam int unsigned StN[NumSt] = '{SN, MN};
  localparam logic [7:0] StMask[NumSt] = '{8'b0000_1110, 8'(MMask)};
  localparam int unsigned StCntMax[NumSt] = '{(1 << CntW) - 1, (1 << MCntW) - 1};
  localparam int unsigned RandomCycles = 4000;
  localparam int unsigned BoundCycles = 400;
  localparam int unsigned NumBound = 10;
  localparam int unsigned MaxCycles = 2 * RandomCycles + NumBound * (BoundCycles + 2) + 1000;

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
  logic                    s_block;
  logic        [ CntW-1:0] s_limit;
  logic                    s_advance;
  logic        [   SN-1:0] s_gnt;
  logic        [SIdxW-1:0] s_idx;
  logic        [   MN-1:0] m_req;
  logic                    m_block;
  logic        [MCntW-1:0] m_limit;
  logic                    m_advance;
  logic        [   MN-1:0] m_gnt;
  logic        [MIdxW-1:0] m_idx;

  // Reference model state
  int unsigned             rr_ptr;
  int unsigned             rr_wait      [    N];
  int unsigned             st_cnt       [NumSt] [8];
  bit                      st_flag      [NumSt] [8];
  int unsigned             st_wait      [NumSt] [8];
  int unsigned             st_max_wait  [NumSt] [8];
  int unsigned             st_withdrawn;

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
      .block_i  (s_block),
      .advance_i(s_advance),
      .limit_i  (s_limit),
      .gnt_o    (s_gnt),
      .gnt_idx_o(s_idx)
  );

  idscp_starve_arb #(
      .N      (MN),
      .CntW   (MCntW),
      .CntMask(MMask)
  ) u_starve_m (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .req_i    (m_req),
      .block_i  (m_block),
      .advance_i(m_advance),
      .limit_i  (m_limit),
      .gnt_o    (m_gnt),
      .gnt_idx_o(m_idx)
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

  // Starvation arbiter k: expected grant for the requests r and block b of this cycle.
  function automatic int st_expect(input int unsigned k, input logic [31:0] r, input bit b);
    int first;
    if (b) return -1;
    first = -1;
    for (int unsigned i = 0; i < StN[k]; i++) begin
      if ((first < 0) && st_flag[k][i]) first = i;
    end
    if (first >= 0) return r[first] ? first : -1;
    return lowest(r, StN[k]);
  endfunction

  // Starvation arbiter k: counters, flags and waiting cycles over the rising edge.
  task automatic st_advance(input int unsigned k, input logic [31:0] r, input bit adv,
                            input int exp, input int unsigned limit);
    for (int unsigned i = 0; i < StN[k]; i++) begin
      bit served;
      served = (exp == i) && adv;
      if (r[i] && !served) begin
        st_wait[k][i]++;
        if (st_wait[k][i] > st_max_wait[k][i]) st_max_wait[k][i] = st_wait[k][i];
      end else begin
        st_wait[k][i] = 0;
      end
      if (StMask[k][i] && r[i] && !served) begin
        if (st_cnt[k][i] < StCntMax[k]) st_cnt[k][i]++;
        st_flag[k][i] = (st_cnt[k][i] >= limit);
      end else begin
        st_cnt[k][i]  = 0;
        st_flag[k][i] = 0;
      end
    end
  endtask

  function automatic void check_grant(input string name, input logic [31:0] gnt,
                                      input int unsigned idx, input int exp);
    if (exp < 0) begin
      if (gnt != 0) fail($sformatf("%s: grant %b, expected none", name, gnt));
      if (idx != 0) fail($sformatf("%s: index %0d without a grant", name, idx));
    end else begin
      if (gnt != (32'(1) << exp)) fail($sformatf("%s: grant %b, expected %0d", name, gnt, exp));
      if (idx != exp) fail($sformatf("%s: index %0d, expected %0d", name, idx, exp));
    end
  endfunction

  task automatic reset_models();
    rr_ptr = 0;
    for (int unsigned i = 0; i < N; i++) rr_wait[i] = 0;
    for (int unsigned k = 0; k < NumSt; k++) begin
      for (int unsigned i = 0; i < 8; i++) begin
        st_cnt[k][i]  = 0;
        st_flag[k][i] = 0;
        st_wait[k][i] = 0;
      end
    end
  endtask

  // One cycle: check the settled grants, then advance the models over the rising edge.
  task automatic cycle_check(input bit check_rr_fairness);
    int pe;
    int re;
    int se;
    int me;
    #0.1;
    pe = lowest(32'(req), N);
    re = rr_expect();
    se = st_expect(0, 32'(s_req), s_block);
    me = st_expect(1, 32'(m_req), m_block);
    check_grant("prio", 32'(p_gnt), 32'(p_idx), pe);
    check_grant("rr", 32'(r_gnt), 32'(r_idx), re);
    check_grant("starve", 32'(s_gnt), 32'(s_idx), se);
    check_grant("starve mask", 32'(m_gnt), 32'(m_idx), me);
    // A flagged candidate that withdrew its request: nobody is granted.
    if (!s_block && (se < 0) && (s_req != '0)) st_withdrawn++;
    if (!m_block && (me < 0) && (m_req != '0)) st_withdrawn++;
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
    st_advance(0, 32'(s_req), s_advance, se, 32'(s_limit));
    st_advance(1, 32'(m_req), m_advance, me, 32'(m_limit));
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
      for (int unsigned i = 0; i < MN; i++) begin
        if (!m_req[i] || (($urandom % 100) < 3)) m_req[i] = ($urandom % 100) < 60;
        else if (m_advance && m_gnt[i]) m_req[i] = ($urandom % 100) < 60;
      end
      s_advance = ($urandom % 100) < adv_pct;
      m_advance = ($urandom % 100) < adv_pct;
      s_block   = ($urandom % 100) < 10;
      m_block   = ($urandom % 100) < 10;
      if (n % 500 == 0) s_limit = CntW'($urandom);
      if (n % 500 == 250) m_limit = MCntW'($urandom % 24);
      cycle_check(1'b0);
    end
  endtask

  // Expected worst wait of requester i of arbiter k with every requester requesting from an
  // idle cycle and every grant consumed; -1: no bound (uncounted, or the limit too small);
  // -2: requester 0 is never granted again after the first flag (L' < K).
  function automatic int st_bound(input int unsigned k, input int unsigned i,
                                  input int unsigned limit);
    int unsigned lim;
    int unsigned below;
    int unsigned all;
    lim   = (limit == 0) ? 1 : limit;
    below = 0;
    all   = 0;
    for (int unsigned j = 0; j < StN[k]; j++) begin
      if (StMask[k][j]) begin
        all++;
        if (j < i) below++;
      end
    end
    if (i == 0) return (lim >= all) ? int'(all) : -2;
    if (!StMask[k][i] || (lim < below)) return -1;
    return lim + below;
  endfunction

  // Constant requests from everybody, grants always consumed, no block.
  task automatic bound_phase(input int unsigned limit, input int unsigned mlimit);
    // Idle cycle first: every wait counter starts from zero.
    @(negedge clk);
    s_req   = '0;
    m_req   = '0;
    req     = '0;
    s_block = 1'b0;
    m_block = 1'b0;
    cycle_check(1'b0);
    for (int unsigned k = 0; k < NumSt; k++) begin
      for (int unsigned i = 0; i < 8; i++) st_max_wait[k][i] = 0;
    end
    for (int unsigned n = 0; n < BoundCycles; n++) begin
      @(negedge clk);
      s_limit   = CntW'(limit);
      m_limit   = MCntW'(mlimit);
      s_req     = '1;
      m_req     = '1;
      s_advance = 1'b1;
      m_advance = 1'b1;
      req       = '1;
      advance   = 1'b1;
      cycle_check(1'b1);
    end
    for (int unsigned k = 0; k < NumSt; k++) begin
      int unsigned lim;
      lim = (k == 0) ? limit : mlimit;
      for (int unsigned i = 0; i < StN[k]; i++) begin
        int b;
        b = st_bound(k, i, lim);
        if (b >= 0) begin
          if (st_max_wait[k][i] != b) begin
            fail($sformatf(
                 "starve %0d: requester %0d waited at most %0d cycles, limit %0d, %s %0d",
                 k,
                 i,
                 st_max_wait[k][i],
                 lim,
                 "expected",
                 b
                 ));
          end
        end else if ((b == -2) && (st_max_wait[k][i] < BoundCycles / 2)) begin
          fail($sformatf(
               "starve %0d: requester 0 waited only %0d cycles with limit %0d",
               k,
               st_max_wait[k][i],
               lim
               ));
        end
      end
      $display("starve %0d: limit %0d, longest waits %0d %0d %0d %0d %0d %0d", k, lim,
               st_max_wait[k][0], st_max_wait[k][1], st_max_wait[k][2], st_max_wait[k][3],
               st_max_wait[k][4], st_max_wait[k][5]);
    end
  endtask

  initial begin
    cycle        = 0;
    st_withdrawn = 0;
    rst_n        = 1'b0;
    req          = '0;
    advance      = 1'b0;
    s_req        = '0;
    s_block      = 1'b0;
    s_limit      = 4'd3;
    s_advance    = 1'b0;
    m_req        = '0;
    m_block      = 1'b0;
    m_limit      = 8'd8;
    m_advance    = 1'b0;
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
    // Anti-starvation bounds for limits from 0 up; round-robin fairness with full load.
    bound_phase(0, 0);
    bound_phase(1, 1);
    bound_phase(SN - 2, 2);
    bound_phase(3, 3);
    bound_phase(5, 8);
    bound_phase(9, 16);
    bound_phase((1 << CntW) - 1, 40);
    bound_phase(2, 255);
    bound_phase(7, 4);
    bound_phase(4, 100);
    if (st_withdrawn == 0) fail("starve: no flagged candidate withdrew its request");
    $display("starve: %0d cycles with a withdrawn flagged candidate", st_withdrawn);
    random_traffic(RandomCycles, 90);
    $display("TEST PASSED");
    $finish;
  end

endmodule
