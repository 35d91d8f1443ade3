// idscp_ctq_tb_pkg: classes of the CTQ unit bench: check bookkeeping, the cycle engine with the
// requester models and the reference model, and the test.
`include "idscp_tb_cfg.svh"

package idscp_ctq_tb_pkg;

  import idscp_dv_pkg::*;
  import idscp_ref_pkg::*;

  localparam idscp_cfg_pkg::cfg_t Cfg = `IDSCP_TB_CFG;
  localparam int unsigned N = Cfg.num_cmp_harts;

  `include "idscp_ctq_checks.sv"
  `include "idscp_ctq_bench.sv"
  `include "idscp_ctq_test.sv"

endpackage
