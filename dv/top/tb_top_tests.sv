// tb_top_tests: the one bench of the top-level tests. Instantiates the harness tb_top and runs
// the test that the plusarg +test=<name> names; every test class of the suite is compiled in
// (idscp_top_tests.svh), so the complex is built once per configuration for all of them. Each
// test's folder dv/unit/<name>/ holds its test class, its programs and its configurations.
`include "idscp_tb_cfg.svh"

module tb_top_tests;

  import idscp_dv_pkg::*;
  import idscp_top_tb_pkg::*;
  import idscp_agents_pkg::*;

  `include "idscp_top_tests.svh"

tb_top u_tb ();

  initial begin
    string name;
    idscp_top_test test;
    wait (g_env != null);
    if (!$value$plusargs("test=%s", name)) begin
      idscp_report::fatal("tb_top_tests", "no test named: run with +test=<name>");
    end
    test = make_test(name, g_env);
    if (test == null) begin
      idscp_report::fatal("tb_top_tests", $sformatf("no top-level test named %s", name));
    end
    test.run();
    test.finish();
    $finish;
  end

endmodule
