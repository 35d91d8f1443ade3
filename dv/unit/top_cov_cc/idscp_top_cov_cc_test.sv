// idscp_top_cov_cc_test: cover points of the test plan that the other top-level tests leave
// open on the control core (hart 0): the exception causes ECALL from U mode, instruction access
// fault, store access fault and load access fault. The firmware cov_cc (dv/tests/cases/cov_cc.S)
// runs alone: it enters U mode through PMP entry 0 and MRET, stores a word to external memory
// and loads it back, and takes an ECALL there; in M mode with MPRV set and MPP = U it stores and
// loads a second external word (the AXI scoreboard pairs the four transactions with the model's
// accesses: AxPROT[0] = 0, user privilege); it jumps into
// an address that no block decodes, and stores to and loads from that address; its trap handler
// logs each mcause and the firmware checks the log (verdict). Every retire record is compared
// with the reference model (control-core instruction-set model, M and U modes, PMP, address map),
// and the firmware's DTCM area (trap log, stack) is read back and compared with the model memory.
// A second run (firmware cov_starve_cc, compute program cov_starve_cmp on hart 1 from external
// memory, reference model only) makes the control core's posted word stores and hart 1's loads
// contend for DTCM bank 0 with the anti-starvation limit at its minimum (8), aiming at the cover
// property CoverStarvedGrant of the bank's arbiter in the complex; both programs check their
// data and the DTCM areas are read back.
class idscp_top_cov_cc_test extends idscp_top_rand_test;

  localparam word_t CcData = 32'h0010_0900;  // .bss (trap log) and stack of link_cc.ld
  localparam int unsigned CcDataBytes = 1792;
  localparam word_t CmpArea = 32'h0010_0400;  // words of cov_starve_cmp.c
  localparam int unsigned CmpAreaBytes = 256;

  function new(string name, idscp_top_env env);
    super.new(name, env);
  endfunction

  virtual function void configure();
    add_run("cov_cc", "", BootAddr, 32'h0, 0);
    add_check(0, CcData, CcDataBytes);
    add_run("cov_starve_cc", "cov_starve_cmp", CmpEntryExt, 32'h2, 1);
    runs[1].use_spike = 1'b0;
    add_check(1, CcData, CcDataBytes);
    add_check(1, CmpArea, CmpAreaBytes);
    run_cycles = 400000;
  endfunction

endclass
