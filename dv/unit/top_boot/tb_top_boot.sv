// tb_top_boot: boot and hand-off at the top level. The SoC host loads the control-core
// firmware and the compute program into the ITCM and DTCM through the AXI subordinate (INCR
// bursts), exercises bursts of every type on a DTCM scratch area, checks that the APB debug
// port answers with PSLVERR, and releases the control core. The firmware maps the external
// segments, starts hart 1 at ITCM 0x2000 through the run controller, and checks the CRC32 that
// hart 1 computes from the ITCM and DTCM. Both retire streams are compared with the reference
// model, hart 1's also with Spike's commit log.
module tb_top_boot;

  import idscp_dv_pkg::*;
  import idscp_top_tb_pkg::*;
  import idscp_agents_pkg::*;

  `include "idscp_top_boot_test.sv"

tb_top u_tb ();

  initial begin
    idscp_top_boot_test test;
    wait (g_env != null);
    test = new("top_boot", g_env);
    test.run();
    test.finish();
    $finish;
  end

endmodule
