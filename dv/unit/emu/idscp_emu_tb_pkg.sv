// idscp_emu_tb_pkg: classes of the EMU unit bench: check bookkeeping, the per-cycle stimulus
// item, the cycle engine with the reference model, and the test.
`include "idscp_tb_cfg.svh"

package idscp_emu_tb_pkg;

  import idscp_dv_pkg::*;
  import idscp_ref_pkg::*;

  localparam idscp_cfg_pkg::cfg_t Cfg = `IDSCP_TB_CFG;
  localparam int unsigned NumInj = idscp_pkg::num_inj_arrays(Cfg);

  // Upset table: IDSCP_EMU_UPSET_NUM (the test expands the table itself).
  `include "idscp_emu_upset_paths.svh"
  `include "idscp_emu_checks.sv"
  `include "idscp_emu_item.sv"
  `include "idscp_emu_bench.sv"
  `include "idscp_emu_test.sv"

endpackage
