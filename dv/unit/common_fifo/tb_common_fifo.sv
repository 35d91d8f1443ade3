// tb_common_fifo: unit test of idscp_fifo in three depths (1, 4 and the non-power-of-two 5).
// Random pushes (valid held with stable data until accepted), random back-pressure in phases
// (mostly ready, mostly stalled, random), random flushes and two asynchronous resets in the
// middle of traffic. A reference queue per instance predicts out_valid_o, out_data_o, in_ready_o
// and count_o in every cycle, so any loss, duplication or reordering fails. The test also
// requires each instance to have been full and empty.
`include "idscp_tb_cfg.svh"

module tb_common_fifo;

  localparam int unsigned Width = 12;
  localparam int unsigned NumDuts = 3;
  localparam int unsigned DepthOf[NumDuts] = '{1, 4, 5};
  localparam int unsigned Cycles = 6000;
  localparam int unsigned MaxCycles = Cycles + 1000;

  logic        clk;
  logic        rst_n;
  int unsigned cycle;

  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  function automatic void fail(input string msg);
    $display("TEST FAILED: %s (cycle %0d)", msg, cycle);
    $fatal(1, "tb_common_fifo: %s", msg);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) fail("watchdog: cycle limit reached");
  end

  for (genvar g = 0; g < NumDuts; g++) begin : g_dut
    localparam int unsigned Depth = DepthOf[g];
    localparam int unsigned CntW = $clog2(Depth + 1);

    logic                    flush;
    logic                    in_valid;
    logic                    in_ready;
    logic        [Width-1:0] in_data;
    logic                    out_valid;
    logic                    out_ready;
    logic        [Width-1:0] out_data;
    logic        [ CntW-1:0] count;
    logic        [Width-1:0] model_q     [$];
    int unsigned             pushes;
    int unsigned             pops;
    bit                      seen_full;
    bit                      seen_empty;
    bit                      done = 1'b0;

    idscp_fifo #(
        .Width(Width),
        .Depth(Depth)
    ) dut (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .flush_i    (flush),
        .in_valid_i (in_valid),
        .in_ready_o (in_ready),
        .in_data_i  (in_data),
        .out_valid_o(out_valid),
        .out_ready_i(out_ready),
        .out_data_o (out_data),
        .count_o    (count)
    );

    bit reset_seen = 1'b1;
    always @(negedge rst_n) reset_seen = 1'b1;

    // Inputs change and the model advances at the falling edge; the rising edge in between
    // performs exactly the predicted push and pop.
    initial begin
      int unsigned ready_pct;
      bit          push;
      bit          pop;
      bit          taken;
      flush      = 1'b0;
      in_valid   = 1'b0;
      in_data    = '0;
      out_ready  = 1'b0;
      pushes     = 0;
      pops       = 0;
      seen_full  = 1'b0;
      seen_empty = 1'b0;
      ready_pct  = 50;
      taken      = 1'b0;
      for (int unsigned n = 0; n < Cycles; n++) begin
        @(negedge clk);
        // A reset since the last falling edge (also a short pulse) empties the queue.
        if (reset_seen) begin
          model_q.delete();
          reset_seen = rst_n ? 1'b0 : 1'b1;
        end
        if (!rst_n) begin
          flush     = 1'b0;
          in_valid  = 1'b0;
          out_ready = 1'b0;
          taken     = 1'b0;
          continue;
        end
        // Compare with the model.
        if (out_valid !== (model_q.size() != 0)) fail($sformatf("depth %0d: out_valid", Depth));
        if (out_valid && (out_data !== model_q[0])) begin
          fail($sformatf("depth %0d: out_data %h, expected %h", Depth, out_data, model_q[0]));
        end
        if (count !== CntW'(model_q.size())) begin
          fail($sformatf("depth %0d: count %0d, expected %0d", Depth, count, model_q.size()));
        end
        if (in_ready !== (model_q.size() < Depth)) fail($sformatf("depth %0d: in_ready", Depth));
        if (model_q.size() == Depth) seen_full = 1'b1;
        if (model_q.size() == 0) seen_empty = 1'b1;
        // Back-pressure phases.
        if (n % 500 == 0) ready_pct = (n % 1500 == 0) ? 90 : ((n % 1000 == 0) ? 10 : 50);
        out_ready = ($urandom % 100) < ready_pct;
        // A pending push keeps its data until accepted.
        if (taken) in_valid = 1'b0;
        if (!in_valid) begin
          in_valid = ($urandom % 100) < 60;
          in_data  = Width'($urandom);
        end
        flush = ($urandom % 100) == 0;
        // Predict the edge.
        push  = in_valid && in_ready && !flush;
        pop   = out_valid && out_ready && !flush;
        if (flush) begin
          model_q.delete();
        end else begin
          if (pop) begin
            void'(model_q.pop_front());
            pops++;
          end
          if (push) begin
            model_q.push_back(in_data);
            pushes++;
          end
        end
        // The accepted or flushed word is replaced at the next falling edge.
        taken = push || flush;
      end
      if (!seen_full || !seen_empty) fail($sformatf("depth %0d: never full or empty", Depth));
      $display("fifo depth %0d: %0d pushes, %0d pops", Depth, pushes, pops);
      done = 1'b1;
    end
  end

  initial begin
    cycle = 0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.3;
    rst_n = 1'b1;
    // Asynchronous resets in the middle of traffic, away from the falling edge.
    repeat (2000) @(posedge clk);
    #0.4;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.3;
    rst_n = 1'b1;
    repeat (1777) @(posedge clk);
    #0.2;
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    #0.9;
    rst_n = 1'b1;
    while (!(g_dut[0].done && g_dut[1].done && g_dut[2].done)) @(posedge clk);
    $display("TEST PASSED");
    $finish;
  end

endmodule
