// idscp_top_ctq_deadlock_test: the broadcast deadlock that the first CTQ chapter documented
// (the control core's push waits for room, room waits for a lagging hart, the lagging hart's
// fast-page access waits behind another hart's waiting pop) completes (firmware cc_ctq_deadlock,
// program ctq_deadlock_cmp on harts 1..4 from the ITCM; in bring-up cc_ctq_deadlock_2 and
// ctq_deadlock_cmp_2, harts 1 and 2 from external memory; constants of fp_test.h). A broadcast of
// 3E + 3 words to every hart; the firmware pushes whenever STATUS.level is below E; hart 1 pops
// every word as it comes (it waits in a pop whenever it is ahead); harts 2..N start when hart 1
// has popped E words (the queue is full of words they have not read) and read CTQ_STATUS on the
// fast-page bus before each pop. This class checks:
// * every verdict (the firmware: done, level 0, nothing left to push, no overflow) and each
//   hart's sum of words (computed here from the seed);
// * from the probes of idscp_top_fp_probes.svh: every fast-page request that is not a pop was
//   accepted at once and answered in the next cycle, every request was answered, hart 1's pops
//   waited (longest at least MinWait cycles) and each hart 2..N had requests accepted while it
//   waited.
class idscp_top_ctq_deadlock_test extends idscp_top_sys_test;

  localparam word_t SeedDeadlock = 32'hDEAD_0000;
  localparam int unsigned Words = 3 * FpEntries + 3;
  localparam longint unsigned MinWait = 20;
  localparam int unsigned MinBehind = 1;

  function new(string name, idscp_top_env env);
    super.new(name, env);
  endfunction

  virtual function void configure();
    cc_prog = FpBringup ? "cc_ctq_deadlock_2" : "cc_ctq_deadlock";
    cmp_prog = FpBringup ? "ctq_deadlock_cmp_2" : "ctq_deadlock_cmp";
    cmp_entry = FpCmpEntry;
    hart_mask = FpHarts;
    max_cycles = 300000;
  endfunction

  virtual function word_t expected_result(int unsigned h);
    word_t sum = '0;
    for (int unsigned i = 0; i < Words; i++) sum += SeedDeadlock + word_t'(i) * FpWordStep;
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
