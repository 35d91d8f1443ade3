// idscp_wdt_tb_pkg: the classes of the watchdog unit test: the register-level model of the
// watchdog and heartbeat blocks.
package idscp_wdt_tb_pkg;

  `include "idscp_wdt_model.sv"

endpackage
