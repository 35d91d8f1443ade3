// tb_top_rand_cc: random instruction programs of the control-core ISA (RV32EMC,
// dv/tests/gen_rand_prog.py, fixed seeds) run as the control-core firmware: integer, M and CSR
// operations, loads and stores of every size to the DTCM, the ITCM, uncached external and device
// memory, branches, loops, calls, code written to the ITCM and run after FENCE.I, and traps
// (ECALL, EBREAK, illegal encodings, misaligned and unmapped accesses) through a handler. Two of
// the runs also start compute hart 1 on a random compute program, which runs concurrently (Spike
// and model comparison as in top_rand_cmp). The control core's retire stream is compared with
// the reference model's control-core instruction-set model; the DTCM areas are read back.
module tb_top_rand_cc;

  import idscp_dv_pkg::*;
  import idscp_agents_pkg::*;
  import idscp_top_tb_pkg::*;

  `include "idscp_top_rand_test.sv"
  `include "idscp_top_rand_cc_test.sv"

tb_top u_tb ();

  initial begin
    idscp_top_rand_cc_test test;
    wait (g_env != null);
    test = new("top_rand_cc", g_env);
    test.run();
    test.finish();
    $finish;
  end

endmodule
