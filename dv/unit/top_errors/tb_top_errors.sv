// tb_top_errors: bus errors on compute loads. The AXI memory answers one line with SLVERR,
// one with DECERR and one with RUSER poison in the cacheable segment, and a device-segment word
// with SLVERR; each load of hart 1 there must take a precise load access fault (cause 5, mtval
// = address) on that hart, a store to the ITCM a store access fault (firewall), and execution
// continues. The retire stream is compared with the reference model (with the same error
// ranges; Spike models no bus errors). The APB debug port must answer every access with
// PSLVERR. Asynchronous interrupt activity on irq_i runs throughout (no hart enables
// interrupts).
module tb_top_errors;

  import idscp_dv_pkg::*;
  import idscp_agents_pkg::*;
  import idscp_top_tb_pkg::*;

  `include "idscp_top_errors_test.sv"

tb_top u_tb ();

  initial begin
    idscp_top_errors_test test;
    wait (g_env != null);
    test = new("top_errors", g_env);
    test.run();
    test.finish();
    $finish;
  end

endmodule
