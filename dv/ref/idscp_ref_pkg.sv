// idscp_ref_pkg: transaction-level reference model of the complex: the RISC-V assembler used by
// directed tests, the memory map and the instruction-set model of both cores.
package idscp_ref_pkg;

  `include "idscp_rv_asm.sv"
  `include "idscp_ref_mem.sv"
  `include "idscp_ref_hart.sv"

endpackage
