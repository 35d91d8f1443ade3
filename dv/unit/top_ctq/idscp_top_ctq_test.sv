// idscp_top_ctq_test: the context transfer queue at the top level (constants of ctq_test.h).
// Server-main: compute harts 1..4 from the ITCM, firmware cc_ctq, program ctq_cmp. Bring-up:
// harts 1 and 2, firmware cc_ctq_2, program ctq_cmp_2, whose code is in external memory except
// the driver's restore routine and the resume code (ITCM, as in server-main). The transfers and
// the context load are the driver's routines (sw/idscp_drv.c: idscp_ctq_broadcast,
// idscp_ctq_push_n, idscp_ctq_restore).
// Runs, each from a reset: server-main runs the full programs (placement 0 of both routines)
// and then the fifteen other placements of the broadcast routine in the firmware and of the
// restore routine in the compute program, each at 0, 2, 4 and 6 bytes from an 8-byte boundary
// (cc_ctq_p<c> with ctq_cmp_p<m>, the programs built with CTQ_BROADCAST_ONLY: phase A alone);
// bring-up runs the full programs once.
// Checks:
// * broadcast: the control core writes CONFIG (mask every hart, 32 words, broadcast) and pushes
//   32 words (the first 16, 4 in bring-up, right after CONFIG into the empty queue, each later
//   round after a STATUS read and at most into the free entries); each hart waits in WFI until
//   its hand-over interrupt is pending (enabled in mie with mstatus.MIE = 0: it wakes the hart
//   and is not taken), then pops the 32 words through its fast page with x0-relative loads
//   (word 0 to mepc, words 1..31 to x1..x31) and returns to the resume PC, where every register
//   must hold its word (checked by the hart); every PUSH of the broadcast is answered without error
//   (none refused; the firmware also checks that STATUS reads not busy before CONFIG and that
//   STATUS.overflow reads 0 before CONFIG, in the STATUS read after the last push and after the
//   transfer is done); printed: the push runs, the STATUS reads and each hart's pops;
// * the customer's latency target: from the cycle the queue accepts the CONFIG write to the
//   cycle the last hart fetches the resume PC (its ITCM fetch request granted), printed as "CTQ
//   broadcast latency" for every run; its figure is the worst of the sixteen placement runs,
//   compared with the target of 200 cycles for 4 harts in server-main only (the specification
//   gives no bring-up target);
// * (full runs) abort mid-broadcast: hart 1 pops the pushed part of a second broadcast (16
//   words, the bring-up queue's 4 entries there), then waits in a pop; the control core aborts;
//   the waiting pop and every later pop of the other harts take a load access fault with mtval =
//   the pop address, CTQ_STATUS of the other harts reads aborted and no destination, the
//   control core's STATUS reads aborted, not busy, level 0; the abort drops the hand-over
//   interrupts the transfer's first push raised (each hart then enables it for a few cycles and
//   must find mip bit 16 clear and take no interrupt; checked by the hart); nothing hangs (the
//   cycle watchdog of the base test);
// * (full runs) restart from a context: each hart is restarted by the run controller at the
//   context-load entry, waits in WFI with the hand-over interrupt enabled (mie bit 16,
//   mstatus.MIE), takes it when its own 32-word context's first word is valid, masks it and
//   enters the driver's restore routine, and resumes with every register at its word;
// * the retire streams of every hart against the reference model (idscp_top_sys_sb: in a full
//   run one hand-over interrupt (the restart phase's; the broadcast's wakes the hart without a
//   trap and the interrupt of the aborted transfer is dropped), one access fault and one restart
//   per compute hart; none in a placement run).
class idscp_top_ctq_test extends idscp_top_sys_test;

  localparam longint unsigned LatencyTarget = 200;
  localparam int unsigned LatencyTargetHarts = 4;
  localparam int unsigned FirstHart = 1;
  localparam int unsigned LastHart = CtqCfg.num_cmp_harts;
  localparam int unsigned CtxWords = 32;
  localparam longint unsigned RunCycles = 400000;  // cycle budget of one run

  typedef struct {
    string cc_prog;
    string cmp_prog;
    int cc_place;  // bytes of the broadcast routine past an 8-byte boundary (-1: as linked)
    int cmp_place;  // the same for the restore routine
    bit full;  // phases A, B and C (else the broadcast alone)
  } run_t;

  run_t runs[$];
  longint unsigned latency[$];  // figure of each run (0: not measured)
  int unsigned irq_before[MaxHarts];
  int unsigned faults_before[MaxHarts];
  int unsigned restarts_before[MaxHarts];

  function new(string name, idscp_top_env env);
    super.new(name, env);
  endfunction

  function void add_run(string cc_prog, string cmp_prog, int cc_place, int cmp_place, bit full);
    run_t r;
    r.cc_prog = cc_prog;
    r.cmp_prog = cmp_prog;
    r.cc_place = cc_place;
    r.cmp_place = cmp_place;
    r.full = full;
    runs.push_back(r);
  endfunction

  virtual function void configure();
    if (LastHart != 2 && LastHart != 4)
      idscp_report::fatal(name, $sformatf("no programs for %0d harts", LastHart));
    if (CtqBringup) begin
      add_run("cc_ctq_2", "ctq_cmp_2", -1, -1, 1'b1);
    end else begin
      add_run("cc_ctq", "ctq_cmp", 0, 0, 1'b1);
      for (int unsigned c = 0; c < 8; c += 2) begin
        for (int unsigned m = 0; m < 8; m += 2) begin
          if (c == 0 && m == 0) continue;
          add_run($sformatf("cc_ctq_p%0d", c), $sformatf("ctq_cmp_p%0d", m), c, m, 1'b0);
        end
      end
    end
    cc_prog   = runs[0].cc_prog;
    cmp_prog  = runs[0].cmp_prog;
    cmp_entry = CtqEntryPc;
    hart_mask = CtqHarts;
  endfunction

  // The run's figure (0 when it could not be measured: an error is reported then).
  task check_latency(int unsigned i, output longint unsigned figure);
    longint unsigned last = 0;
    bit seen = 1'b1;
    string where;
    figure = 0;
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
    figure = last - ctq_cfg_cycles[0];
    where  = placement(i);
    $display("CTQ broadcast latency, %0d harts, run %0d (%s): %0d cycles", LastHart, i, where,
             figure);
  endtask

  // The placement of run i's routines, as printed.
  function string placement(int unsigned i);
    if (runs[i].cc_place < 0) return "routines as linked";
    return $sformatf(
        "broadcast routine +%0d, restore routine +%0d", runs[i].cc_place, runs[i].cmp_place
    );
  endfunction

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

  // Interrupts, access faults and restarts the scoreboard adopted in run i (a full run: one
  // each per compute hart; a placement run: none), and the CONFIG writes (phase A, B and one per
  // hart in phase C; phase A alone).
  function void check_adopted(int unsigned i);
    int unsigned each = runs[i].full ? 1 : 0;
    int unsigned configs = runs[i].full ? 2 + LastHart - FirstHart + 1 : 1;
    for (int unsigned h = FirstHart; h <= LastHart; h++) begin
      int unsigned irqs = sys_sb.irq_taken[h] - irq_before[h];
      int unsigned faults = sys_sb.faults_adopted[h] - faults_before[h];
      int unsigned restarts = sys_sb.restarts[h] - restarts_before[h];
      void'(idscp_report::check(
          irqs == each && faults == each && restarts == each,
          name,
          $sformatf(
              {
                "run %0d, hart %0d: %0d interrupts, %0d access faults, %0d restarts; ",
                "expected %0d each"
              },
              i,
              h,
              irqs,
              faults,
              restarts,
              each)
      ));
    end
    void'(idscp_report::check(
        ctq_cfg_cycles.size() == configs,
        name,
        $sformatf(
            "run %0d: %0d CONFIG writes seen, expected %0d", i, ctq_cfg_cycles.size(), configs)
    ));
  endfunction

  function void note_before();
    for (int unsigned h = 0; h < MaxHarts; h++) begin
      irq_before[h] = sys_sb.irq_taken[h];
      faults_before[h] = sys_sb.faults_adopted[h];
      restarts_before[h] = sys_sb.restarts[h];
    end
  endfunction

  // The figure: the worst run (every placement), against the target in server-main.
  function void check_figure();
    longint unsigned worst = 0;
    int unsigned worst_i = 0;
    bit all = 1'b1;
    string line = "";
    foreach (latency[i]) begin
      if (latency[i] == 0) all = 1'b0;
      if (latency[i] > worst) begin
        worst   = latency[i];
        worst_i = i;
      end
      if (runs[i].cc_place < 0) line = {line, $sformatf(" as linked:%0d", latency[i])};
      else
        line = {line, $sformatf(" %0d/%0d:%0d", runs[i].cc_place, runs[i].cmp_place, latency[i])};
    end
    $display("CTQ broadcast latency per placement (broadcast/restore routine offset:cycles):%s",
             line);
    if (!all) return;
    print_figure($sformatf(
                 "CTQ broadcast latency, %0d harts, worst of %0d placements (%s; run %0d)",
                 LastHart,
                 latency.size(),
                 "CONFIG accepted to the last hart's resume fetch",
                 worst_i
                 ), worst, "cycles");
    // The target is the customer's server-main figure (a broadcast to 4 harts).
    if (LastHart != LatencyTargetHarts) return;
    void'(idscp_report::check(
        worst <= LatencyTarget,
        name,
        $sformatf(
            "CTQ broadcast latency %0d cycles (run %0d) above the target of %0d",
            worst,
            worst_i,
            LatencyTarget)
    ));
  endfunction

  virtual task body();
    bit all_in;
    foreach (runs[i]) begin
      longint unsigned figure;
      string phases = "broadcast";
      if (runs[i].full) phases = "broadcast, abort, restart";
      idscp_report::info(
          name, $sformatf(
          "run %0d: firmware %s, compute %s (%s)", i, runs[i].cc_prog, runs[i].cmp_prog, phases));
      if (i != 0) env.final_check();
      cc_prog  = runs[i].cc_prog;
      cmp_prog = runs[i].cmp_prog;
      load_files();
      ctq_probe_clear();
      note_before();
      reset_and_boot();
      max_cycles = env.cycle() + RunCycles;
      wait_verdicts(all_in);
      check_results();
      check_latency(i, figure);
      latency.push_back(figure);
      check_pushes();
      check_adopted(i);
    end
    check_figure();
  endtask

endclass
