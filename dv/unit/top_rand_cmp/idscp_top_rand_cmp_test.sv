// idscp_top_rand_cmp_test: random RV32IMAC programs on compute hart 1, one run each from reset:
// rand_cmp_1 and rand_cmp_4 from the ITCM (main configuration only: the bring-up ITCM holds no
// code at 0x2000), rand_cmp_2, rand_cmp_3 and the shorter rand_cmp_5 and rand_cmp_6 from
// cacheable external memory, each under one of the AXI timing profiles of idscp_top_rand_test
// (out-of-order responses in all).
class idscp_top_rand_cmp_test extends idscp_top_rand_test;

  localparam word_t CmpArea = 32'h0010_0400;  // data, signature, stack of the programs
  localparam int unsigned CmpAreaBytes = 1024;

  function new(string name, idscp_top_env env);
    super.new(name, env);
  endfunction

  virtual function void configure();
    bit itcm_code = env.cfg.itcm_bytes >= 32'h8000;
    if (itcm_code) add_run("cc_boot_tcm", "rand_cmp_1", CmpEntryTcm, 32'h2, 0);
    add_run("cc_boot_ext", "rand_cmp_2", CmpEntryExt, 32'h2, 0);
    add_run("cc_boot_ext", "rand_cmp_3", CmpEntryExt, 32'h2, 1);
    if (itcm_code) add_run("cc_boot_tcm", "rand_cmp_4", CmpEntryTcm, 32'h2, 2);
    else add_run("cc_boot_ext", "rand_cmp_2", CmpEntryExt, 32'h2, 2);
    add_run("cc_boot_ext", "rand_cmp_5", CmpEntryExt, 32'h2, 0);
    add_run("cc_boot_ext", "rand_cmp_6", CmpEntryExt, 32'h2, 1);
    foreach (runs[i]) add_check(i, CmpArea, CmpAreaBytes);
  endfunction

endclass
