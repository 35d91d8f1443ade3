// tb_formal_prio_arb: simulation of the formal wrapper idscp_fv_prio_arb (dv/formal) at the
// parameter sets of the proof (N = 1, 4, 7). The wrapper's properties run as concurrent
// assertions; random request vectors of changing density drive every instance, and the bench
// checks that every requester of every instance was granted. Fixed seed (make test).
module tb_formal_prio_arb;

  localparam int unsigned Cycles = 20000;
  localparam int unsigned MaxCycles = Cycles + 100;

  logic        clk;
  logic        rst_n;
  int unsigned cycle;
  int unsigned density;

  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  function automatic void fail(input string msg);
    $display("TEST FAILED: %s (cycle %0d)", msg, cycle);
    $fatal(1, "tb_formal_prio_arb: %s", msg);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) fail("watchdog: cycle limit reached");
  end

  // Random vector with each bit set with the given percentage.
  function automatic logic [31:0] rand_vec(input int unsigned pct);
    logic [31:0] v;
    for (int unsigned i = 0; i < 32; i++) v[i] = ($urandom % 100) < pct;
    return v;
  endfunction

  localparam int unsigned NumSets = 3;
  localparam int unsigned SetN[NumSets] = '{1, 4, 7};

  for (genvar s = 0; s < NumSets; s++) begin : g_set
    localparam int unsigned N = SetN[s];
    logic [N-1:0] req;
    logic [N-1:0] granted;

    idscp_fv_prio_arb #(
        .N(N)
    ) u_fv (
        .clk_i (clk),
        .rst_ni(rst_n),
        .req_i (req)
    );

    always @(negedge clk) req <= N'(rand_vec(density));

    always @(posedge clk) begin
      if (!rst_n) granted <= '0;
      else granted <= granted | u_fv.gnt;
    end
  end

  initial begin
    cycle   = 0;
    density = 50;
    rst_n   = 1'b0;
    repeat (2) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned n = 0; n < Cycles; n++) begin
      @(negedge clk);
      if (n % 500 == 0) density = $urandom % 101;
    end
    if (g_set[0].granted != '1) fail("N=1: a requester was never granted");
    if (g_set[1].granted != '1) fail("N=4: a requester was never granted");
    if (g_set[2].granted != '1) fail("N=7: a requester was never granted");
    $display("TEST PASSED");
    $finish;
  end

endmodule
