// tb_formal_starve_arb: simulation of the formal wrapper idscp_fv_starve_arb (dv/formal) at the
// parameter sets of the proof (N, CntW = 2, 2; 3, 2; 4, 3). The wrapper's properties run as
// concurrent assertions. Each phase starts with a reset and picks the mode, the watched requester
// and the limit. Free phases: requests held until served (sometimes dropped), random advance and
// a limit that changes now and then. Bound phases (the assumptions of the starvation bound):
// grant consumed every cycle, limit held at N - 2 or more (N - 1 or more when requester 0 is
// watched), heavy requests. The bench checks that every instance reached the starvation bound
// (limit + N - 2 waiting cycles) in some bound phase. Fixed seed (make test).
module tb_formal_starve_arb;

  localparam int unsigned Phases = 24;
  localparam int unsigned PhaseCycles = 1000;
  localparam int unsigned MaxCycles = Phases * (PhaseCycles + 4) + 100;

  logic        clk;
  logic        rst_n;
  int unsigned cycle;
  int unsigned adv_pct;

  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  function automatic void fail(input string msg);
    $display("TEST FAILED: %s (cycle %0d)", msg, cycle);
    $fatal(1, "tb_formal_starve_arb: %s", msg);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) fail("watchdog: cycle limit reached");
  end

  localparam int unsigned NumSets = 3;
  localparam int unsigned SetN[NumSets] = '{2, 3, 4};
  localparam int unsigned SetCntW[NumSets] = '{2, 2, 3};

  for (genvar s = 0; s < NumSets; s++) begin : g_set
    localparam int unsigned N = SetN[s];
    localparam int unsigned CntW = SetCntW[s];
    localparam int unsigned IdxWidth = (N > 1) ? $clog2(N) : 1;
    logic        [       N-1:0] req;
    logic        [    CntW-1:0] limit;
    logic                       advance;
    logic        [IdxWidth-1:0] watch;
    logic                       bound;
    logic        [       N-1:0] served_q;
    int unsigned                at_bound;

    idscp_fv_starve_arb #(
        .N   (N),
        .CntW(CntW)
    ) u_fv (
        .clk_i    (clk),
        .rst_ni   (rst_n),
        .req_i    (req),
        .limit_i  (limit),
        .advance_i(advance),
        .watch_i  (watch),
        .bound_i  (bound)
    );

    // Grants consumed at the last edge.
    always @(posedge clk) served_q <= advance ? u_fv.gnt : '0;

    // Per-cycle inputs change at the falling edge; the initial block sets watch, bound and the
    // limit while it holds the reset, between the rising and the falling edge.
    always @(negedge clk) begin
      if (!rst_n) begin
        req     <= '0;
        advance <= 1'b0;
      end else begin
        for (int unsigned i = 0; i < N; i++) begin
          if (bound) begin
            if (!req[i] || served_q[i]) req[i] <= ($urandom % 100) < 90;
          end else if (!req[i] || (($urandom % 100) < 3) || served_q[i]) begin
            req[i] <= ($urandom % 100) < 60;
          end
        end
        advance <= bound || (($urandom % 100) < adv_pct);
        if (!bound && (($urandom % 100) < 2)) limit <= CntW'($urandom);
      end
    end

    // Worst case of the starvation bound reached.
    always @(posedge clk) begin
      if (rst_n && bound && u_fv.watch_req && (u_fv.wait_q == u_fv.wait_limit)) begin
        at_bound <= at_bound + 1;
      end
    end

    // Start of a phase (called in reset): mode, watched requester and limit.
    task automatic start_phase(input bit bound_mode);
      int unsigned min_limit;
      bound = bound_mode;
      watch = IdxWidth'($urandom % N);
      min_limit = (watch == '0) ? N - 1 : N - 2;
      if (bound_mode) begin
        limit = CntW'(min_limit + $urandom % ((1 << CntW) - min_limit));
      end else begin
        limit = CntW'($urandom);
      end
    endtask
  end

  initial begin
    cycle             = 0;
    adv_pct           = 70;
    g_set[0].at_bound = 0;
    g_set[1].at_bound = 0;
    g_set[2].at_bound = 0;
    rst_n             = 1'b0;
    for (int unsigned p = 0; p < Phases; p++) begin
      rst_n = 1'b0;
      g_set[0].start_phase(p % 2 == 1);
      g_set[1].start_phase(p % 2 == 1);
      g_set[2].start_phase(p % 2 == 1);
      repeat (2) @(posedge clk);
      #0.3;
      rst_n   = 1'b1;
      adv_pct = 30 + $urandom % 71;
      repeat (PhaseCycles) @(posedge clk);
      #0.3;
    end
    for (int unsigned s = 0; s < NumSets; s++) begin
      int unsigned hits;
      case (s)
        0: hits = g_set[0].at_bound;
        1: hits = g_set[1].at_bound;
        default: hits = g_set[2].at_bound;
      endcase
      $display("N=%0d CntW=%0d: starvation bound reached in %0d cycles", SetN[s], SetCntW[s], hits);
      if (hits == 0) fail($sformatf("N=%0d: starvation bound never reached", SetN[s]));
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
