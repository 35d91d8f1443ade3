// tb_common_cdc: unit test of idscp_cdc_handshake between two unrelated clocks.
// Two instances: 2.5 ns source to 7.3 ns destination, and 7.3 ns source to 2.5 ns destination.
// The source offers random words at random times (valid held with stable data until accepted);
// the destination takes them with random ready. A scoreboard per instance checks that every
// accepted word arrives once, in order, unchanged. Both resets are asserted together in the
// middle of the traffic (the word in flight is dropped by both sides); at the end the queues
// must be drained.
`include "idscp_tb_cfg.svh"

module tb_common_cdc;

  localparam int unsigned Width = 20;
  localparam int unsigned WordsPerPhase = 150;
  localparam realtime FastHalf = 1.25ns;
  localparam realtime SlowHalf = 3.65ns;
  localparam int unsigned MaxFastCycles = 40000;

  logic        fast_clk;
  logic        slow_clk;
  logic        rst_n;
  int unsigned fast_cycle;
  int unsigned done_count;

  initial fast_clk = 1'b0;
  always #(FastHalf) fast_clk = ~fast_clk;
  // The slow clock starts with an offset so that the edges of the two clocks drift.
  initial begin
    slow_clk = 1'b0;
    #0.37ns;
    forever #(SlowHalf) slow_clk = ~slow_clk;
  end

  function automatic void fail(input string msg);
    $display("TEST FAILED: %s (fast cycle %0d)", msg, fast_cycle);
    $fatal(1, "tb_common_cdc: %s", msg);
  endfunction

  always @(posedge fast_clk) begin
    fast_cycle <= fast_cycle + 1;
    if (fast_cycle > MaxFastCycles) fail("watchdog: cycle limit reached");
  end

  // Phase control: 1 = first traffic phase, 2 = second (after the reset).
  int unsigned phase;

  for (genvar g = 0; g < 2; g++) begin : g_pair
    logic                    src_clk;
    logic                    dst_clk;
    logic                    src_valid;
    logic                    src_ready;
    logic        [Width-1:0] src_data;
    logic                    dst_valid;
    logic                    dst_ready;
    logic        [Width-1:0] dst_data;
    logic        [Width-1:0] expect_q  [$];
    int unsigned             sent;
    int unsigned             received;

    assign src_clk = (g == 0) ? fast_clk : slow_clk;
    assign dst_clk = (g == 0) ? slow_clk : fast_clk;

    idscp_cdc_handshake #(
        .Width(Width)
    ) dut (
        .src_clk_i  (src_clk),
        .src_rst_ni (rst_n),
        .src_valid_i(src_valid),
        .src_ready_o(src_ready),
        .src_data_i (src_data),
        .dst_clk_i  (dst_clk),
        .dst_rst_ni (rst_n),
        .dst_valid_o(dst_valid),
        .dst_ready_i(dst_ready),
        .dst_data_o (dst_data)
    );

    // Source side: inputs change after the rising edge; an accepted word is recorded.
    initial begin
      bit accepted;
      src_valid = 1'b0;
      src_data  = '0;
      sent      = 0;
      forever begin
        @(posedge src_clk);
        accepted = rst_n && src_valid && src_ready;
        if (accepted) begin
          expect_q.push_back(src_data);
          sent = sent + 1;
        end
        // Inputs change only after the edge (no race with the flops that sample them).
        #0.2ns;
        if (accepted) src_valid = 1'b0;
        if (!rst_n) begin
          src_valid = 1'b0;
        end else if (!src_valid && (sent < WordsPerPhase * phase) && (($urandom % 100) < 40)) begin
          src_valid = 1'b1;
          src_data  = Width'($urandom);
        end
      end
    end

    // Destination side: random ready; every taken word must be the oldest sent one.
    initial begin
      dst_ready = 1'b0;
      received  = 0;
      forever begin
        @(posedge dst_clk);
        if (rst_n && dst_valid && dst_ready) begin
          if (expect_q.size() == 0) fail($sformatf("pair %0d: word %h not sent", g, dst_data));
          if (dst_data !== expect_q[0]) begin
            fail($sformatf("pair %0d: received %h, expected %h", g, dst_data, expect_q[0]));
          end
          void'(expect_q.pop_front());
          received = received + 1;
        end
        #0.2ns;
        dst_ready = ($urandom % 100) < 50;
      end
    end

    // The reset drops the word in flight on both sides.
    always @(negedge rst_n) expect_q.delete();
  end

  task automatic wait_drained(input int unsigned target);
    while ((g_pair[0].sent < target) || (g_pair[1].sent < target) ||
           (g_pair[0].expect_q.size() != 0) || (g_pair[1].expect_q.size() != 0)) begin
      @(posedge slow_clk);
    end
  endtask

  initial begin
    fast_cycle = 0;
    phase      = 1;
    rst_n      = 1'b0;
    #20ns;
    rst_n = 1'b1;
    // First phase, then a reset while words are in flight.
    while ((g_pair[0].sent < WordsPerPhase / 2) || (g_pair[1].sent < WordsPerPhase / 2)) begin
      @(posedge slow_clk);
    end
    #1.1ns;
    rst_n = 1'b0;
    #30ns;
    rst_n = 1'b1;
    wait_drained(WordsPerPhase);
    phase = 2;
    wait_drained(2 * WordsPerPhase);
    for (int unsigned g = 0; g < 2; g++) begin
      $display("cdc pair %0d: %0d sent, %0d received", g,
               (g == 0) ? g_pair[0].sent : g_pair[1].sent,
               (g == 0) ? g_pair[0].received : g_pair[1].received);
    end
    // At most the one word in flight at the reset may be missing.
    if (g_pair[0].received < 2 * WordsPerPhase - 1) fail("pair 0: words lost");
    if (g_pair[1].received < 2 * WordsPerPhase - 1) fail("pair 1: words lost");
    $display("TEST PASSED");
    $finish;
  end

endmodule
