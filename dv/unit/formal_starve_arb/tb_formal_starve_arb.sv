// tb_formal_starve_arb: simulation of the formal wrapper idscp_fv_starve_arb (dv/formal) at the
// parameter sets of the proof (N, CntW, CntMask = 2, 2, default; 3, 2, default; 4, 3, default;
// 6, 2, the TCM mask 011100). The wrapper's properties run as concurrent assertions next to the
// block's own. Each phase starts with a reset and picks the mode, the watched requester and the
// limit. Free phases: requests held until served (sometimes dropped), random block and advance,
// a limit that changes now and then. Bound phases (the assumptions of the starvation bound):
// advance in every cycle, limit held with L' = max(limit, 1) at least the number of counted
// requesters below the watched one (all counted ones when requester 0 is watched), heavy requests
// (other requesters sometimes withdraw), block only while the wrapper's blocked-cycle count is
// below its budget. The bench checks that every instance reached the bound (with and without
// blocked cycles in it) and saw a flagged requester withdraw. Fixed seed (make test).
module tb_formal_starve_arb;

  localparam int unsigned Phases = 32;
  localparam int unsigned PhaseCycles = 1000;
  localparam int unsigned MaxCycles = Phases * (PhaseCycles + 4) + 100;

  logic        clk;
  logic        rst_n;
  int unsigned cycle;
  int unsigned adv_pct;
  int unsigned blk_pct;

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

  localparam int unsigned NumSets = 4;
  localparam int unsigned SetN[NumSets] = '{2, 3, 4, 6};
  localparam int unsigned SetCntW[NumSets] = '{2, 2, 3, 2};
  // Counter masks; 0 selects the default of the block (every requester but 0).
  localparam int unsigned SetMask[NumSets] = '{0, 0, 0, 28};

  for (genvar s = 0; s < NumSets; s++) begin : g_set
    localparam int unsigned N = SetN[s];
    localparam int unsigned CntW = SetCntW[s];
    localparam logic [N-1:0] CntMask = (SetMask[s] == 0) ? ~N'(1) : N'(SetMask[s]);
    localparam int unsigned IdxWidth = (N > 1) ? $clog2(N) : 1;
    logic        [       N-1:0] req;
    logic                       block;
    logic        [    CntW-1:0] limit;
    logic                       advance;
    logic        [IdxWidth-1:0] watch;
    logic                       bound;
    logic        [       N-1:0] served_q;
    int unsigned                at_bound;
    int unsigned                at_bound_blk;
    int unsigned                withdrawn;

    idscp_fv_starve_arb #(
        .N      (N),
        .CntW   (CntW),
        .CntMask(CntMask)
    ) u_fv (
        .clk_i    (clk),
        .rst_ni   (rst_n),
        .req_i    (req),
        .block_i  (block),
        .advance_i(advance),
        .limit_i  (limit),
        .watch_i  (watch),
        .bound_i  (bound)
    );

    // Grants consumed at the last edge.
    always @(posedge clk) served_q <= advance ? u_fv.gnt : '0;

    // Per-cycle inputs change at the falling edge; the initial block sets watch, bound and the
    // limit while it holds the reset, between the rising and the falling edge.
    always @(negedge clk) begin
      logic [N-1:0] nreq;
      bit           phase_now;
      if (!rst_n) begin
        req     <= '0;
        block   <= 1'b0;
        advance <= 1'b0;
      end else begin
        nreq = req;
        for (int unsigned i = 0; i < N; i++) begin
          if (bound) begin
            if (!nreq[i] || served_q[i]) nreq[i] = ($urandom % 100) < 90;
            else if ((i != 32'(watch)) && (($urandom % 100) < 2)) nreq[i] = 1'b0;
          end else if (!nreq[i] || (($urandom % 100) < 3) || served_q[i]) begin
            nreq[i] = ($urandom % 100) < 60;
          end
        end
        req <= nreq;
        // A blocked cycle counts in the wrapper's budget when the watched requester requests
        // with its flag set (requester 0: when it requests).
        phase_now = nreq[watch] && ((watch == '0) || u_fv.ref_flag_q[watch]);
        if (bound && phase_now) block <= (($urandom % 100) < blk_pct) && (u_fv.blk_q < u_fv.budget);
        else block <= ($urandom % 100) < blk_pct;
        advance <= bound || (($urandom % 100) < adv_pct);
        if (!bound && (($urandom % 100) < 2)) limit <= CntW'($urandom);
      end
    end

    // Worst case of the starvation bound reached; a flagged candidate that withdrew.
    always @(posedge clk) begin
      if (rst_n && bound && u_fv.watch_req && !block && (u_fv.wait_q == u_fv.wait_limit)) begin
        at_bound <= at_bound + 1;
        if (u_fv.blk_q != '0) at_bound_blk <= at_bound_blk + 1;
      end
      if (rst_n && !block && (u_fv.ref_flag_q != '0) && ((u_fv.ref_first & req) == '0)) begin
        withdrawn <= withdrawn + 1;
      end
    end

    // Start of a phase (called in reset): mode, watched requester and limit.
    task automatic start_phase(input bit bound_mode);
      int unsigned need;
      int unsigned lim_min;
      need = 0;
      if (bound_mode) begin
        // The watched requester: requester 0 or a counted one.
        do watch = IdxWidth'($urandom % N); while ((watch != '0) && !CntMask[watch]);
        for (int unsigned j = 0; j < N; j++) begin
          if (CntMask[j] && ((watch == '0) || (j < 32'(watch)))) need++;
        end
        lim_min = (need == 0) ? 0 : need;
        limit   = CntW'(lim_min + $urandom % ((1 << CntW) - lim_min));
      end else begin
        watch = IdxWidth'($urandom % N);
        limit = CntW'($urandom);
      end
      bound = bound_mode;
    endtask
  end

  initial begin
    cycle = 0;
    adv_pct = 70;
    blk_pct = 10;
    rst_n = 1'b0;
    g_set[0].at_bound = 0;
    g_set[1].at_bound = 0;
    g_set[2].at_bound = 0;
    g_set[3].at_bound = 0;
    g_set[0].at_bound_blk = 0;
    g_set[1].at_bound_blk = 0;
    g_set[2].at_bound_blk = 0;
    g_set[3].at_bound_blk = 0;
    g_set[0].withdrawn = 0;
    g_set[1].withdrawn = 0;
    g_set[2].withdrawn = 0;
    g_set[3].withdrawn = 0;
    for (int unsigned p = 0; p < Phases; p++) begin
      rst_n = 1'b0;
      g_set[0].start_phase(p % 2 == 1);
      g_set[1].start_phase(p % 2 == 1);
      g_set[2].start_phase(p % 2 == 1);
      g_set[3].start_phase(p % 2 == 1);
      repeat (2) @(posedge clk);
      #0.3;
      rst_n   = 1'b1;
      adv_pct = 30 + $urandom % 71;
      blk_pct = (p % 4 < 2) ? 0 : 5 + $urandom % 30;
      repeat (PhaseCycles) @(posedge clk);
      #0.3;
    end
    for (int unsigned s = 0; s < NumSets; s++) begin
      int unsigned hits;
      int unsigned hits_blk;
      int unsigned wd;
      case (s)
        0: begin
          hits = g_set[0].at_bound;
          hits_blk = g_set[0].at_bound_blk;
          wd = g_set[0].withdrawn;
        end
        1: begin
          hits = g_set[1].at_bound;
          hits_blk = g_set[1].at_bound_blk;
          wd = g_set[1].withdrawn;
        end
        2: begin
          hits = g_set[2].at_bound;
          hits_blk = g_set[2].at_bound_blk;
          wd = g_set[2].withdrawn;
        end
        default: begin
          hits = g_set[3].at_bound;
          hits_blk = g_set[3].at_bound_blk;
          wd = g_set[3].withdrawn;
        end
      endcase
      $display("N=%0d CntW=%0d: bound reached in %0d cycles (%0d with blocked cycles), %0d %s",
               SetN[s], SetCntW[s], hits, hits_blk, wd, "cycles with a withdrawn candidate");
      if (hits == 0) fail($sformatf("N=%0d: starvation bound never reached", SetN[s]));
      if (hits_blk == 0) fail($sformatf("N=%0d: bound with blocked cycles never reached", SetN[s]));
      if (wd == 0) fail($sformatf("N=%0d: no flagged candidate withdrew", SetN[s]));
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
