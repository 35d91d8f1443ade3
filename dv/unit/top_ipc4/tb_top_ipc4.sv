// tb_top_ipc4: four compute harts (1..4) run independent CRC32 loops from cache at once: code
// through the I-cache from cacheable external memory, each hart with its own table, buffer and
// stack, table and buffer read through the D-cache. Each hart marks the start of each of its
// eight passes; the first two warm the caches. The steady-state window runs from the last
// hart's start of pass 2 to the first hart's end of its last pass (all four in the loop
// throughout); the figure is all instructions the four harts retire in it divided by its
// cycles. Prints "IPC 4-hart <value>" and fails below the customer's target of 0.85 (main
// configuration). Every hart's retire stream is compared with the reference model and with
// Spike (one run of four harts, ids 1..4; up to each hart's exit store), each hart's buffer
// CRC with an independent computation. AXI reads 20 cycles, writes 4.
module tb_top_ipc4;

  import idscp_dv_pkg::*;
  import idscp_agents_pkg::*;
  import idscp_top_tb_pkg::*;

  `include "idscp_top_ipc4_test.sv"

tb_top u_tb ();

  initial begin
    idscp_top_ipc4_test test;
    wait (g_env != null);
    test = new("top_ipc4", g_env);
    test.run();
    test.finish();
    $finish;
  end

endmodule
