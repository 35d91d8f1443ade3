// idscp_top_rand_cc_test: random instruction programs of the control-core ISA (RV32EMC,
// dv/tests/gen_rand_prog.py, fixed seeds) run as the control-core firmware: integer, M and CSR
// operations, loads and stores of every size to the DTCM, the ITCM, uncached external and device
// memory, branches, loops, calls, code written to the ITCM and run after FENCE.I, and traps
// (ECALL, EBREAK, illegal encodings, misaligned and unmapped accesses) through a handler. Two of
// the runs also start compute hart 1 on a random compute program, which runs concurrently (Spike
// and model comparison as in top_rand_cmp). The control core's retire stream is compared with
// the reference model's control-core instruction-set model; the DTCM areas are read back.
class idscp_top_rand_cc_test extends idscp_top_rand_test;

  localparam word_t CcArea = 32'h0010_0A00;  // data, signature, trap log of the firmware
  localparam int unsigned CcAreaBytes = 512;
  localparam word_t CcStack = 32'h0010_0F00;
  localparam int unsigned CcStackBytes = 256;
  localparam word_t CmpArea = 32'h0010_0400;
  localparam int unsigned CmpAreaBytes = 1024;

  function new(string name, idscp_top_env env);
    super.new(name, env);
  endfunction

  virtual function void configure();
    add_run("rand_cc_1", "", BootAddr, 32'h0, 0);
    add_run("rand_cc_2", "rand_cmpbg_1", CmpEntryExt, 32'h2, 1);
    if (env.cfg.itcm_bytes >= 32'h8000) add_run("rand_cc_3", "rand_cmpbg_2", CmpEntryTcm, 32'h2, 2);
    else add_run("rand_cc_2", "rand_cmpbg_1", CmpEntryExt, 32'h2, 2);
    foreach (runs[i]) begin
      add_check(i, CcArea, CcAreaBytes);
      add_check(i, CcStack, CcStackBytes);
      if (runs[i].hart_mask != 0) add_check(i, CmpArea, CmpAreaBytes);
    end
  endfunction

endclass
