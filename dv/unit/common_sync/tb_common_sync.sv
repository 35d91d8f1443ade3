// tb_common_sync: unit test of idscp_sync, idscp_reset_sync and idscp_clock_gate.
//   sync:        a 4-bit input from an unrelated 7.3 ns clock appears on q_o exactly two rising
//                edges of the 2.5 ns clock after it was sampled; reset gives ResetValue.
//   reset_sync:  rst_no falls with rst_ni at once (between edges) and rises on the second
//                rising edge after rst_ni rises; with test_en_i it follows rst_ni directly.
//   clock_gate:  with a random enable from a rising-edge flop the gated clock has a pulse in
//                exactly the cycles whose enable was set at the previous edge, never rises while
//                the clock is low, and a flop on the gated clock captures the value a flop on the
//                free clock held before the same edge (no simulation race).
`include "idscp_tb_cfg.svh"

module tb_common_sync;

  localparam int unsigned Width = 4;
  localparam logic [Width-1:0] ResetValue = 4'h9;
  localparam int unsigned Cycles = 3000;

  logic                    clk;
  logic                    slow_clk;
  logic                    rst_n;
  int unsigned             cycle;

  logic        [Width-1:0] async_d;
  logic        [Width-1:0] sync_q;
  logic        [Width-1:0] sampled        [3];

  logic                    rs_in_n;
  logic                    rs_test_en;
  logic                    rs_out_n;

  logic                    cg_en_q;
  logic                    cg_test_en;
  logic                    gclk;
  logic        [      7:0] free_cnt_q;
  logic        [      7:0] gated_cap_q;
  int unsigned             gated_edges;
  int unsigned             expected_edges;

  initial clk = 1'b0;
  always #1.25 clk = ~clk;
  initial begin
    slow_clk = 1'b0;
    #0.61;
    forever #3.65 slow_clk = ~slow_clk;
  end

  function automatic void fail(input string msg);
    $display("TEST FAILED: %s (cycle %0d)", msg, cycle);
    $fatal(1, "tb_common_sync: %s", msg);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Cycles + 500) fail("watchdog: cycle limit reached");
  end

  idscp_sync #(
      .Width     (Width),
      .ResetValue(ResetValue)
  ) u_sync (
      .clk_i (clk),
      .rst_ni(rst_n),
      .d_i   (async_d),
      .q_o   (sync_q)
  );

  idscp_reset_sync u_reset_sync (
      .clk_i    (clk),
      .rst_ni   (rs_in_n),
      .test_en_i(rs_test_en),
      .rst_no   (rs_out_n)
  );

  idscp_clock_gate u_cg (
      .clk_i    (clk),
      .en_i     (cg_en_q),
      .test_en_i(cg_test_en),
      .clk_o    (gclk)
  );

  // Source of the asynchronous input.
  always @(posedge slow_clk) async_d <= Width'($urandom);

  // Synchronizer: compare with the input sampled two edges earlier.
  always @(posedge clk) begin
    if (!rst_n) begin
      if (sync_q !== ResetValue) fail("sync: reset value");
    end else if (cycle > 4) begin
      if (sync_q !== sampled[1]) fail($sformatf("sync: q %h, expected %h", sync_q, sampled[1]));
    end
    sampled[1] = sampled[0];
    sampled[0] = async_d;
  end

  // Clock gate: enable from a rising-edge flop, a free-running counter, a capture flop.
  always_ff @(posedge clk) begin
    cg_en_q    <= 1'($urandom);
    free_cnt_q <= free_cnt_q + 1'b1;
  end

  always_ff @(posedge gclk) gated_cap_q <= free_cnt_q;

  logic [7:0] cnt_before_edge;
  logic       gate_open;
  always @(posedge clk) begin
    cnt_before_edge = free_cnt_q;
    gate_open       = cg_en_q || cg_test_en;
    if (gate_open && rst_n) expected_edges++;
  end

  always @(posedge gclk) begin
    if (!clk) fail("clock gate: gated clock rose while the clock is low");
    if (rst_n) gated_edges++;
  end

  // After a gated edge the capture flop holds the counter value from before that edge.
  always @(negedge clk) begin
    if (rst_n && gate_open && (cycle > 4) && (gated_cap_q !== cnt_before_edge)) begin
      fail($sformatf("clock gate: captured %h, expected %h", gated_cap_q, cnt_before_edge));
    end
  end

  task automatic test_reset_sync();
    // Assertion between edges is immediate.
    @(negedge clk);
    #0.3;
    rs_in_n = 1'b0;
    #0.1;
    if (rs_out_n !== 1'b0) fail("reset_sync: assertion not immediate");
    repeat (2) @(posedge clk);
    // Release between edges: low after the first edge, high after the second.
    #0.4;
    rs_in_n = 1'b1;
    #0.1;
    if (rs_out_n !== 1'b0) fail("reset_sync: released early");
    @(posedge clk);
    #0.1;
    if (rs_out_n !== 1'b0) fail("reset_sync: released after one edge");
    @(posedge clk);
    #0.1;
    if (rs_out_n !== 1'b1) fail("reset_sync: not released after two edges");
    // Scan test mode bypasses the synchronizer.
    rs_test_en = 1'b1;
    #0.2;
    rs_in_n = 1'b0;
    #0.1;
    if (rs_out_n !== 1'b0) fail("reset_sync: test mode assertion");
    #0.2;
    rs_in_n = 1'b1;
    #0.1;
    if (rs_out_n !== 1'b1) fail("reset_sync: test mode release not direct");
    rs_test_en = 1'b0;
    repeat (3) @(posedge clk);
  endtask

  initial begin
    cycle          = 0;
    rst_n          = 1'b1;
    rs_in_n        = 1'b1;
    rs_test_en     = 1'b0;
    cg_test_en     = 1'b0;
    gated_edges    = 0;
    expected_edges = 0;
    async_d        = '0;
    free_cnt_q     = '0;
    // Reset edges before the first clock edge.
    #0.5;
    rst_n   = 1'b0;
    rs_in_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.1;
    if (sync_q !== ResetValue) fail("sync: reset value");
    rst_n   = 1'b1;
    rs_in_n = 1'b1;
    repeat (3) @(posedge clk);
    for (int unsigned k = 0; k < 5; k++) test_reset_sync();
    repeat (Cycles / 2) @(posedge clk);
    // Scan test enable forces the clock on.
    #0.3;
    cg_test_en = 1'b1;
    repeat (50) @(posedge clk);
    #0.3;
    cg_test_en = 1'b0;
    repeat (Cycles / 2) @(posedge clk);
    @(negedge clk);
    if (gated_edges != expected_edges) begin
      fail($sformatf("clock gate: %0d gated edges, expected %0d", gated_edges, expected_edges));
    end
    $display("sync: clock gate passed %0d of %0d edges", gated_edges, cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
