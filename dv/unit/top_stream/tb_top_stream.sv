// tb_top_stream: streaming loads at 20-cycle AXI latency. The AXI memory answers every read 20
// cycles after its AR handshake with consecutive beats and never back-pressures (fixed mode;
// an observer on the port checks both). Two runs, each booted from reset: hart 1 alone, then
// harts 1..4 at once. Each hart fills its own 8 KB buffer in cacheable external memory by
// stores (no write allocation, so the buffer stays cold), then streams it with unrolled word
// loads (32 per iteration) between two marker stores. Figure: bytes loaded by the retired loads
// between the markers over the cycles from the first issue (earliest start marker retire less
// the 3-cycle issue-to-retire distance) to the last retire of such a load. Prints
// "STREAM 4-hart", "STREAM 1-hart" (bytes/cycle) and whether the customer's 4.00 bytes/cycle
// is met; a missed target does not fail the test. Every hart's retire stream is compared with
// the reference model and with Spike (one run per case; in the four-hart case up to each
// hart's exit store), each hart's buffer sum with an independent computation.
module tb_top_stream;

  import idscp_dv_pkg::*;
  import idscp_agents_pkg::*;
  import idscp_top_tb_pkg::*;

  `include "idscp_top_stream_test.sv"

tb_top u_tb ();

  initial begin
    idscp_top_stream_test test;
    wait (g_env != null);
    test = new("top_stream", g_env);
    test.run();
    test.finish();
    $finish;
  end

endmodule
