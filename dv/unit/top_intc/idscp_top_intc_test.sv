// idscp_top_intc_test: the interrupt controller and timer at the top level (firmware cc_intc,
// compute program intc_cmp on harts 1..4 from the ITCM, 64 sources; in bring-up cc_intc_2 and
// intc_cmp_2 on harts 1 and 2 from external memory, 16 sources; common hart code intc_hart.c;
// constants of intc_test.h). Every hart (target 0 = control core, 1..N compute) enables the sources
// it owns (s % (N + 1)), the control core sets priorities (1 + s % 7) and trigger types (edge when
// s % 3 == 0, in bring-up s % 4 == 0, so that every target owns edge sources). The interrupt agent
// drives the sources; each hart claims and completes its sources in its handler and acknowledges
// each claim in the source's word; the probes of idscp_top_intc_probes.svh release a level source
// when they see its acknowledge. Checks:
// * every source, triggered alone in a random order, is claimed exactly once, by its owner
//   (acknowledge words and their order, observed at the TCM ports and read back at the end);
// * bursts of three sources of one target raised together are claimed in priority order (the
//   highest first, the lowest index on a tie);
// * software interrupts (MSIP written by the SoC host through the AXI subordinate, then by the
//   control core) and timer interrupts (each hart's MTIMECMP) on every hart; the harts check the
//   time of their timer interrupt against their compare;
// * the WFI wake latency of every hart from its timer and software interrupt lines to the
//   retirement of the interrupt trap (printed, "WFI wake latency");
// * the retire streams of all harts against the reference model (idscp_top_sys_sb applies each
//   interrupt the design takes).
class idscp_top_intc_test extends idscp_top_sys_test;

  localparam int unsigned NumTargets = IntcNumHartsTb;
  localparam int unsigned NumSources = IntcNumSourcesTb;
  localparam int unsigned PrioLevels = 7;
  localparam int unsigned EdgeEvery = IntcBringup ? 4 : 3;
  localparam int unsigned BurstSize = 3;
  // Edge pulses: at least the chapter's minimum pulse width of an edge source (three clk_core
  // periods, Gateway).
  localparam int unsigned PulsePs = 8000;
  localparam int unsigned AckTimeoutCycles = 20000;
  localparam int unsigned ReadyTimeoutCycles = 100000;
  localparam word_t MarkReady = 32'h31;
  localparam int unsigned MsipOffset = 32'h200;

  int unsigned expected_claims[NumSources];

  function new(string name, idscp_top_env env);
    super.new(name, env);
  endfunction

  virtual function void configure();
    if (IntcCfg.num_cmp_harts != 2 && IntcCfg.num_cmp_harts != 4)
      idscp_report::fatal(name, $sformatf("no programs for %0d harts", IntcCfg.num_cmp_harts));
    cc_prog = IntcBringup ? "cc_intc_2" : "cc_intc";
    cmp_prog = IntcBringup ? "intc_cmp_2" : "intc_cmp";
    cmp_entry = IntcBringup ? CmpEntryExt : CmpEntryTcm;
    hart_mask = IntcCmpHarts;
    max_cycles = 2000000;
  endfunction

  static function int unsigned owner(int unsigned s);
    return s % NumTargets;
  endfunction
  static function int unsigned prio(int unsigned s);
    return 1 + s % PrioLevels;
  endfunction
  static function bit is_edge(int unsigned s);
    return (s % EdgeEvery) == 0;
  endfunction

  task trigger(int unsigned s);
    expected_claims[s]++;
    if (is_edge(s)) begin
      env.irq.pulse(s, PulsePs);
    end else begin
      intc_level_active[s] = 1'b1;
      env.irq.set_level(s, 1'b1);
    end
  endtask

  // Waits until source s has n acknowledges; 0 after the time-out.
  task wait_acks(int unsigned s, int unsigned n, output bit ok);
    int unsigned c = 0;
    while (intc_ack_count[s] < n && c < AckTimeoutCycles) begin
      env.wait_cycles(1);
      c++;
    end
    ok = intc_ack_count[s] >= n;
  endtask

  task wait_ready();
    int unsigned c = 0;
    bit ready = 1'b0;
    while (!ready && c < ReadyTimeoutCycles) begin
      ready = 1'b1;
      for (int unsigned h = 0; h < NumTargets; h++) ready &= intc_mark_value[h] == MarkReady;
      env.wait_cycles(1);
      c++;
    end
    if (!ready) idscp_report::fatal(name, "the harts did not all mark ready");
  endtask

  task singles();
    int unsigned order[NumSources];
    foreach (order[i]) order[i] = i;
    order.shuffle();
    foreach (order[i]) begin
      bit ok;
      trigger(order[i]);
      wait_acks(order[i], expected_claims[order[i]], ok);
      void'(idscp_report::check(
          ok, name, $sformatf("source %0d (target %0d) not acknowledged", order[i], owner(order[i]))
      ));
    end
  endtask

  // Three sources of target t raised in the same instant; the claims must follow the priority.
  task burst(int unsigned t);
    int unsigned srcs[$];
    int unsigned want[$];
    int unsigned first_log = intc_ack_log_src.size();
    for (int unsigned s = t; s < NumSources && srcs.size() < BurstSize; s += NumTargets)
      srcs.push_back(s);
    want = srcs;
    want.sort() with (int'(PrioLevels - prio(item)) * NumSources + item);
    foreach (srcs[i]) begin
      automatic int unsigned s = srcs[i];
      expected_claims[s]++;
      if (!is_edge(s)) intc_level_active[s] = 1'b1;
    end
    foreach (srcs[i]) begin
      automatic int unsigned s = srcs[i];
      fork
        if (is_edge(s)) env.irq.pulse(s, PulsePs);
        else env.irq.set_level(s, 1'b1);
      join_none
    end
    foreach (srcs[i]) begin
      bit ok;
      wait_acks(srcs[i], expected_claims[srcs[i]], ok);
      void'(idscp_report::check(ok, name, $sformatf("burst source %0d not acknowledged", srcs[i])));
    end
    for (int unsigned i = 0; i < want.size(); i++) begin
      void'(idscp_report::check(
          first_log + i < intc_ack_log_src.size() && intc_ack_log_src[first_log+i] == want[i],
          name,
          $sformatf(
              "target %0d burst: claim %0d was source %0d, expected %0d (priority order)",
              t,
              i,
              (first_log + i < intc_ack_log_src.size()) ? intc_ack_log_src[first_log+i] : -1,
              want[i])
      ));
    end
  endtask

  task end_external_phase();
    idscp_axi_pkg::axi_resp_e resp;
    for (int unsigned h = 0; h < NumTargets; h++) begin
      env.host.write32(idscp_regmap_pkg::TimerBase + MsipOffset + 4 * h, 32'h1, resp);
      void'(idscp_report::check(
          resp == idscp_axi_pkg::AXI_RESP_OKAY,
          name,
          $sformatf(
              "MSIP write of hart %0d answered %0d", h, resp)
      ));
    end
  endtask

  task check_ack_words();
    for (int unsigned s = 0; s < NumSources; s++) begin
      word_t v;
      word_t want = (word_t'(owner(s)) << IntcAckTargetShift) | expected_claims[s];
      read_word(IntcAckBase + 4 * s, v);
      void'(idscp_report::check(
          v == want,
          name,
          $sformatf(
              "source %0d acknowledge word 0x%08h, expected 0x%08h", s, v, want)
      ));
      void'(idscp_report::check(
          intc_ack_foreign[s] == 0,
          name,
          $sformatf(
              "source %0d acknowledged by %0d targets that do not own it", s, intc_ack_foreign[s])
      ));
    end
  endtask

  function void print_wakeups();
    for (int unsigned h = 0; h < NumTargets; h++) begin
      void'(idscp_report::check(
          intc_wake_timer_seen[h] && intc_wake_soft_seen[h],
          name,
          $sformatf(
              "hart %0d: timer wake %0d, software wake %0d seen",
              h,
              intc_wake_timer_seen[h],
              intc_wake_soft_seen[h])
      ));
      if (intc_wake_timer_seen[h])
        print_figure($sformatf("WFI wake latency hart %0d, timer (mtip to trap retire)", h),
                     intc_wake_timer[h], "cycles");
      if (intc_wake_soft_seen[h])
        print_figure($sformatf("WFI wake latency hart %0d, software (msip to trap retire)", h),
                     intc_wake_soft[h], "cycles");
    end
  endfunction

  virtual task body();
    bit all_in;
    foreach (expected_claims[s]) expected_claims[s] = 0;
    reset_and_boot();
    wait_ready();
    singles();
    for (int unsigned t = 0; t < NumTargets; t++) burst(t);
    end_external_phase();
    wait_verdicts(all_in);
    check_results();
    check_ack_words();
    print_wakeups();
  endtask

endclass
