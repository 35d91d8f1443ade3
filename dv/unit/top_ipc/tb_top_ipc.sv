// tb_top_ipc: one compute hart alone on the CRC32 loop from cache (code in the I-cache,
// table and buffer in the D-cache, other harts held). The hart marks the start of each of its
// eight passes; the first two passes warm the caches and the steady-state window runs from the
// start of pass 2 to the end of the last pass. Prints "IPC 1-hart <value>" and fails below the
// customer's target of 0.55 (main configuration).
module tb_top_ipc;

  import idscp_dv_pkg::*;
  import idscp_agents_pkg::*;
  import idscp_top_tb_pkg::*;

  `include "idscp_top_ipc_test.sv"

tb_top u_tb ();

  initial begin
    idscp_top_ipc_test test;
    wait (g_env != null);
    test = new("top_ipc", g_env);
    test.run();
    test.finish();
    $finish;
  end

endmodule
