// idscp_top_inject_reach_test: reach of the 7-bit error-injection bit index at the top level
// (server-main; firmware inject_reach_cc, compute program emu_cmp on harts 1..4 from its normal
// entry, constants of emu_test.h). The firmware injects into the I-cache data parity bits 64 and
// 65 and checks, with the expected values of doc/units/emu.rst and doc/units/icache.rst, the
// self-clearing injection register and the logged corrected I-cache record (hart 1, line,
// syndrome of the flipped half); the base test checks the verdicts and result words (the probes
// returned their values after the refetch) and the retire streams against the reference model.
// This class prints the records the firmware read.
class idscp_top_inject_reach_test extends idscp_top_sys_test;

  function new(string name, idscp_top_env env);
    super.new(name, env);
  endfunction

  virtual function void configure();
    cc_prog = "inject_reach_cc";
    cmp_prog = "emu_cmp";
    cmp_entry = 32'h0000_2000;  // EMU_CMP_ENTRY
    hart_mask = 32'h1E;
    max_cycles = 600000;
  endfunction

  virtual task body();
    bit all_in;
    word_t st;
    word_t syn;
    reset_and_boot();
    wait_verdicts(all_in);
    check_results();
    for (int b = 0; b < 2; b++) begin
      read_word(AuxBase + 4 * (4 + b), st);
      read_word(AuxBase + 4 * (6 + b), syn);
      idscp_report::info(
          name, $sformatf(
          "I-cache data bit %0d: record B_STATUS 0x%08h, syndrome 0x%04h", 64 + b, st, syn));
    end
  endtask

endclass
