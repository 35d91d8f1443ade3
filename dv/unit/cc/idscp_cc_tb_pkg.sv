// idscp_cc_tb_pkg: classes of the control-core unit testbench: responders of the TCM, memory
// and register-bus ports, interrupt driver, retire monitor, scoreboard against the reference
// model, environment, program generators and the tests; the Spike commit-log reader of the
// top-level bench (dv/top) for the tests compared with Spike.
package idscp_cc_tb_pkg;

  import idscp_ref_pkg::*;
  import idscp_dv_pkg::idscp_report;

  typedef logic [31:0] word_t;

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
  `include "../../top/idscp_spike_log.sv"
  `include "idscp_cc_spike_run.sv"
  `include "idscp_cc_spike_sb.sv"
  `include "idscp_cc_spike_progs.sv"
  `include "idscp_cc_spike_test.sv"
  `include "idscp_cc_replay_gen.sv"
  `include "idscp_cc_replay_random_test.sv"
  `include "idscp_cc_replay_poison_test.sv"
  `include "idscp_cc_replay_redirect_test.sv"

endpackage
