// tb_seu_tests: bench of the single-event-upset campaign (doc/seu.rst). Instantiates the
// top-level harness tb_top, the upset injector and the back-door TCM loader, and runs the test
// that +test=<name> names: top_seu_ctrl, top_seu_sup and top_seu_array (the samples of make test)
// or top_seu (the runs of the campaign runner, make seu). A bench of its own: the injector's
// generated cases make the sampled flop variables forceable, which the other top-level tests need
// not pay for.
`include "idscp_tb_cfg.svh"

module tb_seu_tests;

  import idscp_dv_pkg::*;
  import idscp_top_tb_pkg::*;
  import idscp_agents_pkg::*;
  import idscp_seu_pkg::*;

  `include "top_seu/idscp_top_seu_test.sv"

tb_top u_tb ();

  idscp_seu_injector u_inj (.clk_i(u_tb.clk_core));

  idscp_seu_backdoor u_bd (.clk_i(u_tb.clk_core));

  initial begin
    string name;
    idscp_top_seu_test test;
    wait (g_env != null);
    if (!$value$plusargs("test=%s", name)) begin
      idscp_report::fatal("tb_seu_tests", "no test named: run with +test=<name>");
    end
    if (!(name inside {"top_seu", "top_seu_ctrl", "top_seu_sup", "top_seu_array"})) begin
      idscp_report::fatal("tb_seu_tests", $sformatf("no SEU test named %s", name));
    end
    test = new(name, g_env);
    test.run();
    test.finish();
    $finish;
  end

endmodule
