// idscp_top_rand_cmp_test: random instruction programs of the compute ISA
// (dv/tests/gen_rand_prog.py, fixed seeds) run end to end on hart 1, started by the boot firmware:
// from the ITCM (main configuration) and from cacheable external memory through the I-cache, with
// loads and stores of every size to the DTCM, three conflicting cacheable windows and the device
// segment, AMOs and LR/SC on the DTCM, multiply and divide corner cases, CSR accesses, FENCE and
// code written to memory and run after FENCE.I. The AXI memory answers with random latency, back-
// pressure and out-of-order responses. Each retire record is compared with the reference model and
// with Spike's commit log; AXI traffic and final external memory are checked against the
// specification and the model; the DTCM areas are read back and compared with the model.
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
    // The programs are built with --sc-sync: Spike's comparison goes on after an SC that fails
    // in Spike only.
    env.sb.spike_sc_sync = 1'b1;
  endfunction

endclass
