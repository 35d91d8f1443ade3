// tb_formal_rr_arb: simulation of the formal wrapper idscp_fv_rr_arb (dv/formal) at the parameter
// sets of the proof (N = 2, 3, 5). The wrapper's properties run as concurrent assertions.
// Requesters hold their request until their grant is consumed (and sometimes drop it), advance
// models back-pressure of changing strength, and every phase starts with a reset and a new
// watched requester. The bench checks that the fairness bound was reached (N-1 grants of others
// while the watched requester waited) in every instance. Fixed seed (make test).
module tb_formal_rr_arb;

  localparam int unsigned Phases = 12;
  localparam int unsigned PhaseCycles = 2000;
  localparam int unsigned MaxCycles = Phases * (PhaseCycles + 4) + 100;

  logic        clk;
  logic        rst_n;
  int unsigned cycle;
  int unsigned adv_pct;

  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  function automatic void fail(input string msg);
    $display("TEST FAILED: %s (cycle %0d)", msg, cycle);
    $fatal(1, "tb_formal_rr_arb: %s", msg);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) fail("watchdog: cycle limit reached");
  end

  localparam int unsigned NumSets = 3;
  localparam int unsigned SetN[NumSets] = '{2, 3, 5};

  for (genvar s = 0; s < NumSets; s++) begin : g_set
    localparam int unsigned N = SetN[s];
    localparam int unsigned IdxWidth = (N > 1) ? $clog2(N) : 1;
    logic        [       N-1:0] req;
    logic                       advance;
    logic        [IdxWidth-1:0] watch;
    logic        [       N-1:0] served_q;
    int unsigned                at_bound;

    idscp_fv_rr_arb #(
        .N(N)
    ) u_fv (
        .clk_i    (clk),
        .rst_ni   (rst_n),
        .req_i    (req),
        .advance_i(advance),
        .watch_i  (watch)
    );

    // Grants consumed at the last edge.
    always @(posedge clk) served_q <= advance ? u_fv.gnt : '0;

    // Requests and advance change at the falling edge (the initial block sets the watched
    // requester while it holds the reset, between the rising and the falling edge).
    always @(negedge clk) begin
      if (!rst_n) begin
        req     <= '0;
        advance <= 1'b0;
      end else begin
        for (int unsigned i = 0; i < N; i++) begin
          if (!req[i] || (($urandom % 100) < 3) || served_q[i]) req[i] <= ($urandom % 100) < 60;
        end
        advance <= ($urandom % 100) < adv_pct;
      end
    end

    // Worst case of the fairness bound reached.
    always @(posedge clk) begin
      if (rst_n && u_fv.watch_req && (32'(u_fv.fair_cnt_q) == N - 1)) at_bound <= at_bound + 1;
    end
  end

  initial begin
    cycle = 0;
    adv_pct = 70;
    g_set[0].at_bound = 0;
    g_set[1].at_bound = 0;
    g_set[2].at_bound = 0;
    rst_n = 1'b0;
    for (int unsigned p = 0; p < Phases; p++) begin
      rst_n = 1'b0;
      g_set[0].watch = 1'($urandom % SetN[0]);
      g_set[1].watch = 2'($urandom % SetN[1]);
      g_set[2].watch = 3'($urandom % SetN[2]);
      repeat (2) @(posedge clk);
      #0.3;
      rst_n   = 1'b1;
      adv_pct = (p % 3 == 0) ? 100 : 30 + $urandom % 70;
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
      $display("N=%0d: fairness bound reached in %0d cycles", SetN[s], hits);
      if (hits == 0) fail($sformatf("N=%0d: fairness bound never reached", SetN[s]));
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
