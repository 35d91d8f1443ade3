// tb_top_reset: reset in the middle of traffic. The complex boots and hart 1 runs CRC32 from
// external memory with random AXI timing; while AXI transactions are outstanding, both resets
// are asserted asynchronously. After the release the SoC reloads the TCMs and boots again;
// the second run must complete and check exactly like a clean boot (model, Spike, AXI).
module tb_top_reset;

  import idscp_dv_pkg::*;
  import idscp_agents_pkg::*;
  import idscp_top_tb_pkg::*;

  `include "idscp_top_reset_test.sv"

tb_top u_tb ();

  initial begin
    idscp_top_reset_test test;
    wait (g_env != null);
    test = new("top_reset", g_env);
    test.run();
    test.finish();
    $finish;
  end

endmodule
