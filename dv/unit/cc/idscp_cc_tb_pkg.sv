// idscp_cc_tb_pkg: classes of the control-core unit testbench: responders of the TCM, memory
// and register-bus ports, interrupt driver, retire monitor, scoreboard against the reference
// model, environment, program generators and the tests.
package idscp_cc_tb_pkg;

  import idscp_ref_pkg::*;

  `include "idscp_cc_knobs.sv"
  `include "idscp_cc_tcm_resp.sv"
  `include "idscp_cc_mem_resp.sv"
  `include "idscp_cc_rb_resp.sv"
  `include "idscp_cc_irq_drv.sv"
  `include "idscp_cc_retire_item.sv"
  `include "idscp_cc_retire_mon.sv"
  `include "idscp_cc_program.sv"
  `include "idscp_cc_scoreboard.sv"
  `include "idscp_cc_env.sv"
  `include "idscp_cc_dir_progs.sv"
  `include "idscp_cc_prog_gen.sv"
  `include "idscp_cc_cycle_check.sv"
  `include "idscp_cc_directed_test.sv"
  `include "idscp_cc_random_test.sv"
  `include "idscp_cc_upset_test.sv"
  `include "idscp_cc_redirect_progs.sv"
  `include "idscp_cc_redirect_test.sv"
  `include "idscp_cc_replay_test.sv"

endpackage
