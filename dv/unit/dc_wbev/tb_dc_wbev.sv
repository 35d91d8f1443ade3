// tb_dc_wbev: unit test of idscp_dc_wbev, the merge of the eviction buffer's and the store update
// pipeline's write-back error events of one kind onto the serialiser's one input (D-cache
// chapter, Error events; the module's header). Rules checked every cycle against the bench's
// model:
//   - an eviction buffer event goes out in its cycle, with its address and syndrome;
//   - a pipeline event goes out in its cycle when the eviction buffer raises none and none is
//     held; with an eviction buffer event in the same cycle it is held and goes out, whole, in
//     the first cycle without an eviction buffer event;
//   - a held event goes out before a new pipeline event; a pipeline event that arrives while
//     one is held takes the register when the held one goes out in that cycle, and is dropped
//     when the held one stays (an eviction buffer event in that cycle);
//   - no output without an input or a held event.
// Stimulus: random events in phases of different densities, among them runs where both sources
// raise events in the same cycle; reset in the middle of a run. The test counts the cases of each
// rule and fails when one was never made.
`include "idscp_tb_cfg.svh"

module tb_dc_wbev;

  import idscp_pkg::addr_t;

  localparam int unsigned Cycles = 20000;

  logic              clk;
  logic              rst_n;
  int unsigned       cycle;
  int unsigned       errors;

  logic              evb_valid;
  addr_t             evb_addr;
  logic        [6:0] evb_syn;
  logic              up_valid;
  addr_t             up_addr;
  logic        [6:0] up_syn;
  logic              out_valid;
  addr_t             out_addr;
  logic        [6:0] out_syn;

  idscp_dc_wbev u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .evb_valid_i   (evb_valid),
      .evb_addr_i    (evb_addr),
      .evb_syndrome_i(evb_syn),
      .up_valid_i    (up_valid),
      .up_addr_i     (up_addr),
      .up_syndrome_i (up_syn),
      .valid_o       (out_valid),
      .addr_o        (out_addr),
      .syndrome_o    (out_syn)
  );

  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  // Model state: the held pipeline event.
  logic              m_held;
  addr_t             m_addr;
  logic        [6:0] m_syn;

  // Rule counters.
  int unsigned       n_evb_out;
  int unsigned       n_up_direct;
  int unsigned       n_up_held;
  int unsigned       n_held_out;
  int unsigned       n_held_kept;
  int unsigned       n_replaced;
  int unsigned       n_dropped;

  task automatic check(input logic exp_valid, input addr_t exp_addr, input logic [6:0] exp_syn,
                       input string what);
    if (out_valid !== exp_valid) begin
      $display("[%0d] ERROR %s: valid %b, expected %b", cycle, what, out_valid, exp_valid);
      errors++;
    end else if (exp_valid && ((out_addr !== exp_addr) || (out_syn !== exp_syn))) begin
      $display("[%0d] ERROR %s: addr 0x%08h syndrome 0x%02h, expected 0x%08h 0x%02h", cycle, what,
               out_addr, out_syn, exp_addr, exp_syn);
      errors++;
    end
  endtask

  // Inputs change after the rising edge; outputs are checked before the next one.
  int unsigned density_evb;
  int unsigned density_up;

  initial begin
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    evb_valid = 1'b0;
    up_valid = 1'b0;
    evb_addr = '0;
    up_addr = '0;
    evb_syn = '0;
    up_syn = '0;
    m_held = 1'b0;
    m_addr = '0;
    m_syn = '0;
    {n_evb_out, n_up_direct, n_up_held, n_held_out, n_held_kept, n_replaced, n_dropped} = '0;
    repeat (4) @(posedge clk);
    #0.3 rst_n = 1'b1;
    for (cycle = 0; cycle < Cycles; cycle++) begin
      // Phases of 500 cycles with their own densities (percent).
      if (cycle % 500 == 0) begin
        density_evb = $urandom_range(0, 90);
        density_up  = $urandom_range(5, 90);
      end
      // A reset in the middle of the run, with an event possibly held.
      if (cycle == Cycles / 2) begin
        rst_n     = 1'b0;
        m_held    = 1'b0;
        evb_valid = 1'b0;
        up_valid  = 1'b0;
        #0.5 check(1'b0, '0, '0, "in reset");
        @(posedge clk);
        #0.3 rst_n = 1'b1;
      end
      evb_valid = ($urandom_range(0, 99) < density_evb);
      up_valid  = ($urandom_range(0, 99) < density_up);
      evb_addr  = $urandom;
      up_addr   = $urandom;
      evb_syn   = 7'($urandom);
      up_syn    = 7'($urandom);
      #0.5;
      // Model of this cycle's output and of the next held state.
      if (evb_valid) begin
        check(1'b1, evb_addr, evb_syn, "eviction buffer event");
        n_evb_out++;
        if (m_held) begin
          n_held_kept++;
          if (up_valid) n_dropped++;
        end else if (up_valid) begin
          m_held = 1'b1;
          m_addr = up_addr;
          m_syn  = up_syn;
          n_up_held++;
        end
      end else if (m_held) begin
        check(1'b1, m_addr, m_syn, "held pipeline event");
        n_held_out++;
        if (up_valid) begin
          m_addr = up_addr;
          m_syn  = up_syn;
          n_replaced++;
        end else begin
          m_held = 1'b0;
        end
      end else if (up_valid) begin
        check(1'b1, up_addr, up_syn, "pipeline event");
        n_up_direct++;
      end else begin
        check(1'b0, '0, '0, "no event");
      end
      @(posedge clk);
      #0.3;
    end
    $display("cases: eviction buffer events %0d, pipeline events out at once %0d, held %0d,",
             n_evb_out, n_up_direct, n_up_held);
    $display("       held events out %0d, kept behind an eviction buffer event %0d,", n_held_out,
             n_held_kept);
    $display("       taking the register as the held one leaves %0d, dropped %0d", n_replaced,
             n_dropped);
    if ((n_evb_out == 0) || (n_up_direct == 0) || (n_up_held == 0) || (n_held_out == 0) ||
        (n_held_kept == 0) || (n_replaced == 0) || (n_dropped == 0)) begin
      $display("[%0d] ERROR coverage: a rule's case was never made", cycle);
      errors++;
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d error(s)", errors);
    end
    $finish;
  end

endmodule
