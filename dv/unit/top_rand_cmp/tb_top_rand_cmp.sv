// tb_top_rand_cmp: random instruction programs of the compute ISA (dv/tests/gen_rand_prog.py,
// fixed seeds) run end to end on hart 1, started by the boot firmware: from the ITCM (main
// configuration) and from cacheable external memory through the I-cache, with loads and
// stores of every size to the DTCM, three conflicting cacheable windows and the device
// segment, AMOs and LR/SC on the DTCM, multiply and divide corner cases, CSR accesses, FENCE
// and code written to memory and run after FENCE.I. The AXI memory answers with random latency,
// back-pressure and out-of-order responses. Each retire record is compared with the reference
// model and with Spike's commit log; AXI traffic and final external memory are checked against
// the specification and the model; the DTCM areas are read back and compared with the model.
module tb_top_rand_cmp;

  import idscp_dv_pkg::*;
  import idscp_agents_pkg::*;
  import idscp_top_tb_pkg::*;

  `include "idscp_top_rand_test.sv"
  `include "idscp_top_rand_cmp_test.sv"

tb_top u_tb ();

  initial begin
    idscp_top_rand_cmp_test test;
    wait (g_env != null);
    test = new("top_rand_cmp", g_env);
    test.run();
    test.finish();
    $finish;
  end

endmodule
