// idscp_top_fp_wait_test: per-hart fast page at the top level (firmware cc_fp_wait, program
// fp_wait_cmp on harts 1..4 from the ITCM; in bring-up cc_fp_wait_2 and fp_wait_cmp_2, harts 1
// and 2 from external memory; constants of fp_test.h). Hart 1 waits in a fast-page pop on its
// empty view for thousands of cycles while harts 2..N read CTQ_STATUS, write heartbeats and pop
// words every few cycles under a watchdog whose stage-1 limit (100 clk_aon cycles) a hart held
// behind the waiting pop would miss; the firmware checks that no time-out was recorded and that
// it kicked, the harts check every word and status they read. This class checks:
// * every verdict and each hart's sum of words (computed here from the seed);
// * from the probes of idscp_top_fp_probes.svh: every fast-page request that is not a pop was
//   accepted in the cycle it was presented and answered in the next cycle (the CTQ chapter's
//   figures), every request was answered, hart 1's pop waited at least MinWait cycles and each
//   hart 2..N had at least MinBehind requests accepted while it waited.
class idscp_top_fp_wait_test extends idscp_top_sys_test;

  localparam word_t SeedWait = 32'h3A17_0000;
  localparam int unsigned WaitIter = 240;
  localparam longint unsigned MinWait = 2000;
  localparam int unsigned MinBehind = WaitIter;

  function new(string name, idscp_top_env env);
    super.new(name, env);
  endfunction

  virtual function void configure();
    cc_prog = FpBringup ? "cc_fp_wait_2" : "cc_fp_wait";
    cmp_prog = FpBringup ? "fp_wait_cmp_2" : "fp_wait_cmp";
    cmp_entry = FpCmpEntry;
    hart_mask = FpHarts;
    max_cycles = 400000;
  endfunction

  // Every hart pops every word of the broadcast: FP_ENTRIES + 1 words.
  virtual function word_t expected_result(int unsigned h);
    word_t sum = '0;
    for (int unsigned i = 0; i <= FpEntries; i++) sum += SeedWait + word_t'(i) * FpWordStep;
    return sum;
  endfunction

  virtual task body();
    bit all_in;
    reset_and_boot();
    wait_verdicts(all_in);
    check_results();
    fp_probe_check(this, MinWait, MinBehind);
  endtask

endclass
