// tb_top_tests: the one bench of the top-level tests. Instantiates the harness tb_top and runs
// the test that the plusarg +test=<name> names; every test class of the suite is compiled in
// (idscp_top_tests.svh), so the complex is built once per configuration for all of them. Each
// test's folder dv/unit/<name>/ holds its test class, its programs and its configurations; a test
// that observes the design through hierarchical paths also holds its probes
// (idscp_<name>_probes.svh, included below).
`include "idscp_tb_cfg.svh"

module tb_top_tests;

  import idscp_dv_pkg::*;
  import idscp_top_tb_pkg::*;
  import idscp_agents_pkg::*;

  tb_top u_tb ();

  // Base classes of the tests of the system units, then the probes of the tests that observe
  // the design through hierarchical paths under u_tb (variables, functions and always blocks of
  // this module, read by their test classes; each runs only while its test runs).
  `include "top_sys/idscp_top_sys_sb.sv"
  `include "top_sys/idscp_top_sys_test.sv"
  `include "top_ctq/idscp_top_ctq_probes.svh"
  `include "top_emu/idscp_top_emu_probes.svh"
  `include "top_intc/idscp_top_intc_probes.svh"
  `include "top_wdt/idscp_top_wdt_probes.svh"
  `include "top_wdt_reboot/idscp_top_wdt_reboot_probes.svh"
  `include "top_axi_xtab/idscp_top_axi_xtab_probes.svh"
  `include "top_sup_upset/idscp_top_sup_upset_probes.svh"
  `include "top_cmp_ifault/idscp_top_cmp_ifault_probes.svh"
  `include "top_hpm_cc/idscp_top_hpm_cc_probes.svh"
  `include "top_hpm_events/idscp_top_hpm_events_probes.svh"
  `include "top_rcv/idscp_top_rcv_probes.svh"
  `include "top_rcv_csr/idscp_top_rcv_csr_probes.svh"
  `include "top_rcv_csr_inj/idscp_top_rcv_csr_inj_probes.svh"
  `include "top_mbist/idscp_top_mbist_probes.svh"
  `include "top_mbist_common/idscp_top_mbist_probes.svh"
  `include "top_rcv_ecc/idscp_top_rcv_ecc_probes.svh"
  `include "top_rtm/idscp_top_rtm_probes.svh"
  `include "top_rtm_rollback/idscp_top_rtm_rollback_probes.svh"
  `include "top_cg/idscp_top_cg_probes.svh"

  `include "idscp_top_tests.svh"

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
