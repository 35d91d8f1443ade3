// idscp_top_cov_cc_test: cover points of the test plan that the other top-level tests leave
// open on the control core (hart 0): the exception causes ECALL from U mode, instruction access
// fault, store access fault and load access fault. The firmware cov_cc (dv/tests/cases/cov_cc.S)
// runs alone: it enters U mode through PMP entry 0 and MRET and takes an ECALL there, jumps into
// an address that no block decodes, and stores to and loads from that address; its trap handler
// logs each mcause and the firmware checks the log (verdict). Every retire record is compared
// with the reference model (control-core instruction-set model, M and U modes, PMP, address map),
// and the firmware's DTCM area (trap log, stack) is read back and compared with the model memory.
class idscp_top_cov_cc_test extends idscp_top_rand_test;

  localparam word_t CcData = 32'h0010_0900;  // .bss (trap log) and stack of link_cc.ld
  localparam int unsigned CcDataBytes = 1792;

  function new(string name, idscp_top_env env);
    super.new(name, env);
  endfunction

  virtual function void configure();
    add_run("cov_cc", "", BootAddr, 32'h0, 0);
    add_check(0, CcData, CcDataBytes);
    run_cycles = 200000;
  endfunction

endclass
