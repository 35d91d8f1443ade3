// tb_formal_fifo: simulation of the formal wrapper idscp_fv_fifo (dv/formal) at the parameter
// sets of the proof (Width, Depth = 1, 1; 4, 3; 8, 4). The wrapper's properties run as
// concurrent assertions. Each phase starts with a reset and sets how often words are offered and
// taken (filling, draining or balanced traffic) and how often the queue is flushed; track_i picks
// random words to watch. The bench checks that every instance delivered watched words, was full,
// and saw a push and a pop in the same cycle (never at Depth 1). Fixed seed (make test).
module tb_formal_fifo;

  localparam int unsigned Phases = 12;
  localparam int unsigned PhaseCycles = 2000;
  localparam int unsigned MaxCycles = Phases * (PhaseCycles + 4) + 100;

  logic        clk;
  logic        rst_n;
  int unsigned cycle;
  int unsigned in_pct;
  int unsigned out_pct;
  int unsigned flush_pct;

  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  function automatic void fail(input string msg);
    $display("TEST FAILED: %s (cycle %0d)", msg, cycle);
    $fatal(1, "tb_formal_fifo: %s", msg);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) fail("watchdog: cycle limit reached");
  end

  localparam int unsigned NumSets = 3;
  localparam int unsigned SetWidth[NumSets] = '{1, 4, 8};
  localparam int unsigned SetDepth[NumSets] = '{1, 3, 4};

  for (genvar s = 0; s < NumSets; s++) begin : g_set
    localparam int unsigned Width = SetWidth[s];
    localparam int unsigned Depth = SetDepth[s];
    logic                    flush;
    logic                    in_valid;
    logic        [Width-1:0] in_data;
    logic                    out_ready;
    logic                    track;
    int unsigned             delivered;
    int unsigned             full;
    int unsigned             push_pop;

    idscp_fv_fifo #(
        .Width(Width),
        .Depth(Depth)
    ) u_fv (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .flush_i    (flush),
        .in_valid_i (in_valid),
        .in_data_i  (in_data),
        .out_ready_i(out_ready),
        .track_i    (track)
    );

    always @(negedge clk) begin
      flush     <= ($urandom % 1000) < flush_pct;
      in_valid  <= ($urandom % 100) < in_pct;
      in_data   <= Width'($urandom);
      out_ready <= ($urandom % 100) < out_pct;
      track     <= ($urandom % 100) < 15;
    end

    always @(posedge clk) begin
      if (rst_n) begin
        if (u_fv.trk_q && (u_fv.ahead_q == '0) && u_fv.pop) delivered <= delivered + 1;
        if (!u_fv.in_ready) full <= full + 1;
        if (u_fv.push && u_fv.pop) push_pop <= push_pop + 1;
      end
    end
  end

  initial begin
    cycle              = 0;
    in_pct             = 50;
    out_pct            = 50;
    flush_pct          = 0;
    g_set[0].delivered = 0;
    g_set[1].delivered = 0;
    g_set[2].delivered = 0;
    g_set[0].full      = 0;
    g_set[1].full      = 0;
    g_set[2].full      = 0;
    g_set[0].push_pop  = 0;
    g_set[1].push_pop  = 0;
    g_set[2].push_pop  = 0;
    rst_n              = 1'b0;
    for (int unsigned p = 0; p < Phases; p++) begin
      rst_n = 1'b0;
      repeat (2) @(posedge clk);
      #0.3;
      rst_n = 1'b1;
      case (p % 3)
        0: begin
          in_pct  = 80;
          out_pct = 30;
        end
        1: begin
          in_pct  = 30;
          out_pct = 80;
        end
        default: begin
          in_pct  = 20 + $urandom % 80;
          out_pct = 20 + $urandom % 80;
        end
      endcase
      flush_pct = (p % 4 == 3) ? 0 : 5;
      repeat (PhaseCycles) @(posedge clk);
      #0.3;
    end
    for (int unsigned s = 0; s < NumSets; s++) begin
      int unsigned d;
      int unsigned f;
      int unsigned pp;
      case (s)
        0: begin
          d  = g_set[0].delivered;
          f  = g_set[0].full;
          pp = g_set[0].push_pop;
        end
        1: begin
          d  = g_set[1].delivered;
          f  = g_set[1].full;
          pp = g_set[1].push_pop;
        end
        default: begin
          d  = g_set[2].delivered;
          f  = g_set[2].full;
          pp = g_set[2].push_pop;
        end
      endcase
      $display("Width=%0d Depth=%0d: %0d watched words delivered, %0d full cycles, %0d push+pop",
               SetWidth[s], SetDepth[s], d, f, pp);
      // Depth 1: never a push and a pop in one cycle (full refuses the push, empty has no pop).
      if ((d == 0) || (f == 0) || ((pp == 0) != (SetDepth[s] == 1))) begin
        fail($sformatf("Depth=%0d: a case was not reached", SetDepth[s]));
      end
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
