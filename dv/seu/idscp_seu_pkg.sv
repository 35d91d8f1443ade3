// idscp_seu_pkg: the single-event-upset campaign's hand-over class between the test classes
// and the injector module (see idscp_seu_ctrl.sv and doc/seu.rst), and the process control of
// the bench's batch mode (idscp_seu_fork.cpp: a copy of the simulation per injection).
package idscp_seu_pkg;

  `include "idscp_seu_ctrl.sv"

  import "DPI-C" function int idscp_seu_fork(
    input string log,
    input int timeout_s
  );
  import "DPI-C" function int idscp_seu_reap(
    input  int block,
    output int status
  );

endpackage
