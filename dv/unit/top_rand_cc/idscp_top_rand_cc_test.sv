// idscp_top_rand_cc_test: random RV32EMC programs as the control-core firmware, compared with
// the reference model's control-core instruction-set model: rand_cc_1 alone; rand_cc_2 with
// compute hart 1 running rand_cmpbg_1 from external memory at the same time; rand_cc_3 with
// hart 1 running rand_cmpbg_2 from the ITCM (main configuration; bring-up: rand_cc_2 again
// under another AXI timing). The control core's DTCM, ITCM and external traffic then contends
// with the hart's; the hart's stream is compared with the model and Spike as well.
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
