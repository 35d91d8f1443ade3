// idscp_top_ctq_test: the context transfer queue at the top level (constants of ctq_test.h).
// Server-main: compute harts 1..4 from the ITCM, firmware cc_ctq, program ctq_cmp. Bring-up:
// harts 1 and 2, firmware cc_ctq_2, program ctq_cmp_2, whose code is in external memory except
// the trap vector, the pops and the resume code (ITCM, as in server-main).
// Checks:
// * broadcast: the control core writes CONFIG (mask every hart, 32 words, broadcast) and pushes
//   32 words (the first 16, 4 in bring-up, right after CONFIG into the empty queue, each later
//   round after a STATUS read and at most into the free entries); each hart polls its fast-page
//   CTQ_STATUS until it is a destination, then pops the 32 words through its fast page with
//   x0-relative loads (word 0 to mepc, words 1..31 to x1..x31; the first pop waits in the hart's
//   responder slot for the first word) and returns to the resume PC, where every register must
//   hold its word (checked by the hart); every PUSH of the broadcast is answered without error
//   (none refused; the firmware also checks that STATUS reads not busy before CONFIG and that
//   STATUS.overflow reads 0 before CONFIG, in the STATUS read after the last push and after the
//   transfer is done); printed: the push runs, the STATUS reads and each hart's pops;
// * the customer's latency target: from the cycle the queue accepts the CONFIG write to the
//   cycle the last hart fetches the resume PC (its ITCM fetch request granted), printed as "CTQ
//   broadcast latency"; compared with the target of 200 cycles for 4 harts in server-main only
//   (the specification gives no bring-up target);
// * abort mid-broadcast: hart 1 pops the pushed part of a second broadcast (16 words, the
//   bring-up queue's 4 entries there), then waits in a pop; the control core aborts; the
//   waiting pop and every later pop of the other harts take a load access fault with mtval =
//   the pop address, CTQ_STATUS of the other harts reads aborted and no destination, the
//   control core's STATUS reads aborted, not busy, level 0; the abort drops the hand-over
//   interrupts the transfer's first push raised (each hart then enables it for a few cycles and
//   must find mip bit 16 clear and take no interrupt; checked by the hart); nothing hangs (the
//   cycle watchdog of the base test);
// * restart from a context: each hart is restarted by the run controller at the context-load
//   entry, waits in WFI with the hand-over interrupt enabled (mie bit 16, mstatus.MIE), takes
//   it when its own 32-word context's first word is valid, masks it before the first pop and
//   resumes with every register at its word;
// * the retire streams of every hart against the reference model (idscp_top_sys_sb: one
//   hand-over interrupt (the restart phase's; the broadcast is waited for in a pop and the
//   interrupt of the aborted transfer is dropped), one access fault and one restart per
//   compute hart).
class idscp_top_ctq_test extends idscp_top_sys_test;

  localparam longint unsigned LatencyTarget = 200;
  localparam int unsigned LatencyTargetHarts = 4;
  localparam int unsigned FirstHart = 1;
  localparam int unsigned LastHart = CtqCfg.num_cmp_harts;
  localparam int unsigned CtxWords = 32;

  function new(string name, idscp_top_env env);
    super.new(name, env);
  endfunction

  virtual function void configure();
    if (LastHart != 2 && LastHart != 4)
      idscp_report::fatal(name, $sformatf("no programs for %0d harts", LastHart));
    cc_prog = CtqBringup ? "cc_ctq_2" : "cc_ctq";
    cmp_prog = CtqBringup ? "ctq_cmp_2" : "ctq_cmp";
    cmp_entry = CtqEntryPc;
    hart_mask = CtqHarts;
    max_cycles = 400000;
  endfunction

  task check_latency();
    longint unsigned last = 0;
    bit seen = 1'b1;
    if (ctq_cfg_cycles.size() == 0) begin
      idscp_report::error(name, "no CONFIG write reached the context queue");
      return;
    end
    if (ctq_push_cycles.size() != 0) begin
      longint unsigned gap_min = '1;
      longint unsigned gap_max = 0;
      for (int unsigned i = 1; i < ctq_push_cycles.size(); i++) begin
        longint unsigned gap = ctq_push_cycles[i] - ctq_push_cycles[i-1];
        if (gap < gap_min) gap_min = gap;
        if (gap > gap_max) gap_max = gap;
      end
      $display("CTQ broadcast: %0d pushes, first at +%0d, last at +%0d, %0d to %0d cycles apart",
               ctq_push_cycles.size(), ctq_push_cycles[0] - ctq_cfg_cycles[0],
               ctq_push_cycles[ctq_push_cycles.size()-1] - ctq_cfg_cycles[0], gap_min, gap_max);
      print_pushes();
    end
    print_status_reads();
    for (int unsigned h = FirstHart; h <= LastHart; h++) begin
      if (ctq_pops[h] != 0)
        $display(
            "hart %0d: %0d pops, first at +%0d, last at +%0d",
            h,
            ctq_pops[h],
            ctq_first_pop_cycle[h] - ctq_cfg_cycles[0],
            ctq_last_pop_cycle[h] - ctq_cfg_cycles[0]
        );
    end
    for (int unsigned h = FirstHart; h <= LastHart; h++) begin
      if (ctq_handover_seen[h])
        $display(
            "hart %0d: hand-over interrupt at +%0d cycles",
            h,
            ctq_handover_cycle[h] - ctq_cfg_cycles[0]
        );
      if (!ctq_resume_fetch_seen[h]) begin
        idscp_report::error(name, $sformatf(
                            "hart %0d never fetched the resume PC 0x%08h", h, CtqResumePc));
        seen = 1'b0;
        continue;
      end
      $display("hart %0d: resume PC fetched %0d cycles after the CONFIG write", h,
               ctq_resume_fetch_cycle[h] - ctq_cfg_cycles[0]);
      if (ctq_resume_fetch_cycle[h] > last) last = ctq_resume_fetch_cycle[h];
    end
    if (!seen) return;
    print_figure($sformatf(
                 "CTQ broadcast latency, %0d harts (%s)",
                 LastHart,
                 "CONFIG accepted to the last hart's resume fetch"
                 ), last - ctq_cfg_cycles[0], "cycles");
    // The target is the customer's server-main figure (a broadcast to 4 harts).
    if (LastHart != LatencyTargetHarts) return;
    void'(idscp_report::check(
        last - ctq_cfg_cycles[0] <= LatencyTarget,
        name,
        $sformatf(
            "CTQ broadcast latency %0d cycles above the target of %0d",
            last - ctq_cfg_cycles[0],
            LatencyTarget)
    ));
  endtask

  // The push rounds of the firmware: runs of pushes accepted in consecutive cycles.
  function void print_pushes();
    string line = "";
    int unsigned run = 1;
    for (int unsigned i = 1; i <= ctq_push_cycles.size(); i++) begin
      if (i < ctq_push_cycles.size() && ctq_push_cycles[i] == ctq_push_cycles[i-1] + 1) begin
        run++;
        continue;
      end
      line = {line, $sformatf(" %0d@+%0d", run, ctq_push_cycles[i-run] - ctq_cfg_cycles[0])};
      run  = 1;
    end
    $display("CTQ broadcast: push runs (words@first cycle):%s", line);
  endfunction

  // The STATUS reads of the first transfer up to the one after the last push (the level reads
  // of the push loop; the later ones poll for done).
  function void print_status_reads();
    string line = "";
    int unsigned n = 0;
    longint unsigned last_push;
    if (ctq_push_cycles.size() == 0) return;
    last_push = ctq_push_cycles[ctq_push_cycles.size()-1];
    foreach (ctq_status_cycles[i]) begin
      line = {line, $sformatf(" +%0d", ctq_status_cycles[i] - ctq_cfg_cycles[0])};
      n++;
      if (ctq_status_cycles[i] > last_push) break;
    end
    $display("CTQ broadcast: %0d STATUS reads up to the first after the last push, at%s", n, line);
  endfunction

  // The broadcast's pushes: every word pushed once, none refused (a refused push, STATUS.overflow
  // set, loses its word; the firmware checks STATUS.overflow itself too).
  function void check_pushes();
    void'(idscp_report::check(
        ctq_push_cycles.size() == CtxWords,
        name,
        $sformatf(
            "%0d PUSH writes in the broadcast, expected %0d", ctq_push_cycles.size(), CtxWords)
    ));
    void'(idscp_report::check(
        ctq_push_answered == ctq_push_cycles.size(),
        name,
        $sformatf(
            "%0d of the broadcast's %0d PUSH writes answered",
            ctq_push_answered,
            ctq_push_cycles.size())
    ));
    void'(idscp_report::check(
        ctq_push_refused == 0,
        name,
        $sformatf(
            "%0d PUSH writes of the broadcast refused (error response)", ctq_push_refused)
    ));
  endfunction

  function void check_adopted();
    for (int unsigned h = FirstHart; h <= LastHart; h++) begin
      void'(idscp_report::check(
          sys_sb.irq_taken[h] == 1 && sys_sb.faults_adopted[h] == 1 && sys_sb.restarts[h] == 1,
          name,
          $sformatf(
              "hart %0d: %0d interrupts, %0d access faults, %0d restarts; expected 1 each",
              h,
              sys_sb.irq_taken[h],
              sys_sb.faults_adopted[h],
              sys_sb.restarts[h])
      ));
    end
    // Phase A, B and C CONFIG writes (one per hart in phase C).
    void'(idscp_report::check(
        ctq_cfg_cycles.size() == 2 + LastHart - FirstHart + 1,
        name,
        $sformatf(
            "%0d CONFIG writes seen, expected %0d",
            ctq_cfg_cycles.size(),
            2 + LastHart - FirstHart + 1)
    ));
  endfunction

  virtual task body();
    bit all_in;
    reset_and_boot();
    wait_verdicts(all_in);
    check_results();
    check_latency();
    check_pushes();
    check_adopted();
  endtask

endclass
