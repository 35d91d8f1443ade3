// idscp_seu_pkg: the single-event-upset campaign's hand-over class between the test classes
// and the injector module (see idscp_seu_ctrl.sv and doc/seu.rst).
package idscp_seu_pkg;

  `include "idscp_seu_ctrl.sv"

endpackage
