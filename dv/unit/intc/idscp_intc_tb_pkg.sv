// idscp_intc_tb_pkg: the classes of the interrupt-controller unit test: the reference model of
// the interrupt controller and timer (dv/ref/idscp_ref_intc.sv, also part of idscp_ref_pkg).
// The unit test compiles this package alone, without the instruction-set and other models.
package idscp_intc_tb_pkg;

  `include "idscp_ref_intc.sv"

endpackage
