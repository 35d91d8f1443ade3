// idscp_top_wdt_test: the watchdog at the top level (firmware cc_wdt, compute program wdt_cmp on
// hart 1 from the ITCM; in bring-up cc_wdt_2 and wdt_cmp_2, hart 1 from external memory; constants
// of wdt_test.h; hart 2, monitored and never started, exists in both). The firmware checks its own
// steps (one stage-1 interrupt for the hung hart, the restart, the EMU records of the stage-1 and
// stage-2 expiries, STATUS); its verdict and hart 1's verdict are checked by the base test. This
// class checks:
// * hart 1's result: the work sum of all its steps, computed here independently (the hart completed
//   its work after the restart from its checkpoint), and that it was restarted once;
// * the stage-1 interrupt reached the control core: one interrupt trap on hart 0;
// * the directed kick at an expiry edge (probes of idscp_top_wdt_probes.svh): at least one clk_aon
//   edge with a kick and a stage-1 expiry together, and at each one the chapter's outcome: the
//   time-out stands (STATUS bit of the monitored hart set at the next edge) and the count restarts
//   (0 at the next edge);
// * wdt_reset_req_o: low until the stage-2 phase, then high to the end of the test; err_fatal_o
//   rises once in the stage-2 phase (the watchdog's fatal record, which the firmware clears).
class idscp_top_wdt_test extends idscp_top_sys_test;

  function new(string name, idscp_top_env env);
    super.new(name, env);
  endfunction

  virtual function void configure();
    if (WdtCfg.num_cmp_harts < WdtIdleHart)
      idscp_report::fatal(name, $sformatf("hart %0d does not exist", WdtIdleHart));
    cc_prog = WdtBringup ? "cc_wdt_2" : "cc_wdt";
    cmp_prog = WdtBringup ? "wdt_cmp_2" : "wdt_cmp";
    cmp_entry = WdtCmpEntry;
    hart_mask = 32'h1 << WdtHart;
    max_cycles = 600000;
  endfunction

  // The work sum of wdt_cmp.c.
  virtual function word_t expected_result(int unsigned h);
    word_t sum = WdtSumInit;
    for (int unsigned i = 0; i < WdtIterations; i++) sum = sum * WdtMul + (word_t'(i) ^ WdtXor);
    return sum;
  endfunction

  function void check_probes();
    void'(idscp_report::check(
        sys_sb.restarts[WdtHart] == 1,
        name,
        $sformatf(
            "hart %0d restarted %0d times, expected once", WdtHart, sys_sb.restarts[WdtHart])
    ));
    void'(idscp_report::check(
        sys_sb.irq_taken[0] == 1,
        name,
        $sformatf(
            "control core took %0d interrupts, expected 1 (stage 1)", sys_sb.irq_taken[0])
    ));
    print_figure("WDT kick and stage-1 expiry at the same clk_aon edge", wdt_coincidences, "edges");
    void'(idscp_report::check(
        wdt_coincidences != 0, name, "no kick executed at the clk_aon edge of a stage-1 expiry"
    ));
    void'(idscp_report::check(
        wdt_coincidence_bad == 0,
        name,
        $sformatf(
            "%0d of %0d kick-at-expiry edges without the time-out or the count restart",
            wdt_coincidence_bad,
            wdt_coincidences)
    ));
    void'(idscp_report::check(wdt_reset_req_seen, name, "wdt_reset_req_o never rose"));
    void'(idscp_report::check(
        wdt_reset_req_early == 0,
        name,
        $sformatf(
            "wdt_reset_req_o high in %0d cycles before the stage-2 phase", wdt_reset_req_early)
    ));
    void'(idscp_report::check(
        wdt_reset_req_drop == 0, name, "wdt_reset_req_o fell after it rose (held until the reset)"
    ));
    void'(idscp_report::check(
        env.sys.wdt_reset_req === 1'b1,
        name,
        "wdt_reset_req_o low at the end (held until the reset)"
    ));
    void'(idscp_report::check(
        wdt_fatal_rises == 1,
        name,
        $sformatf(
            "err_fatal_o rose %0d times in the stage-2 phase, expected once", wdt_fatal_rises)
    ));
  endfunction

  virtual task body();
    bit all_in;
    reset_and_boot();
    wait_verdicts(all_in);
    check_results();
    check_probes();
  endtask

endclass
