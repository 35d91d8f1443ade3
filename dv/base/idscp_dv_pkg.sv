// idscp_dv_pkg: light verification base classes of the Idaho-SCP testbenches.
// Plain constructors and mailboxes: report counting, transaction, sequence, driver, monitor,
// agent, scoreboard, environment and test.
package idscp_dv_pkg;

  `include "idscp_report.sv"
  `include "idscp_transaction.sv"
  `include "idscp_sequence.sv"
  `include "idscp_driver.sv"
  `include "idscp_monitor.sv"
  `include "idscp_agent.sv"
  `include "idscp_scoreboard.sv"
  `include "idscp_env.sv"
  `include "idscp_test.sv"

endpackage
