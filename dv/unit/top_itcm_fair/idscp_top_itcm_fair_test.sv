// idscp_top_itcm_fair_test: fetch thread select at the ITCM under the control core's fetches
// (server-main; firmware itcm_fair_cc, compute program itcm_fair_cmp on harts 1..4, constants
// of itcm_fair_test.h). The control core polls a DTCM word from its ITCM code; harts 1 and 2
// spin in a `j .` in cacheable external memory (I-cache hits), hart 3 in a `j .` in the ITCM,
// hart 4 runs its loop in the ITCM (twelve addi, a sw to the DTCM, a j back: 14 instructions,
// seven fetch blocks). Two runs: one undisturbed, one with a run-controller restart of hart 4
// (RESTART bit 4, restart PC the entry) at the start of window RestartWindow. Each run counts
// every hart's retire records in NumWindows windows of Window cycles from hart 4's first record
// and checks each window against the bounds below; at the end the firmware clears every RUN
// bit and the DTCM word of hart 4's stores must hold its last retired store's value, FAIR_ADDI
// times the stores since its last start (every record is also compared with the model).
//
// Bounds (conservative; a hart that is starved for good gives zero). L = 16 is the reset value
// of TCMCFG STARVE (register chapter), which the firmware keeps. TCM chapter, arbitration: a
// cmpi request waits at most L + 6 cycles, so an ITCM request of the front end is granted within
// SelCycles = L + 7 cycles of its presentation. Front-end chapter, fetch thread select: a new
// ITCM fetch is selected once the holding register is free, round-robin over the eligible harts;
// counting every one of the N harts ahead of it, a hart that waits for an ITCM block gets it
// within N such requests, N * SelCycles cycles. Hart 4's loop is 7 blocks, and the redirect of
// its j kills at most the 2 blocks its fetch buffer holds beyond it: at most 9 blocks per
// iteration of 14 instructions. Issue is round-robin over the N harts (pipeline chapter), so the
// 14 instructions issue within N * 14 cycles; its store waits for the DTCM (cmpd) at most
// L + 3 cycles; RedirectCycles covers the X-stage redirect and the pipeline depth. An iteration
// therefore takes at most IterCycles = 9 * N * SelCycles + N * 14 + L + 3 + RedirectCycles
// = 919 cycles, and a window must hold at least 14 * floor(Window / IterCycles) = 70 records of
// hart 4 (in a window that a restart sequence overlaps, from the RESTART write to the end of
// the 31-cycle register walk after the pulse, the overlap is taken out of the window first).
// A `j .` hart needs one block per instruction, at most three with the blocks its buffer holds
// when the j is redirected: SpinCycles = 3 * N * SelCycles + N + RedirectCycles = 296 cycles
// per instruction, at least floor(Window / SpinCycles) = 16 records of each of harts 1..3.
// Bring-up has two compute harts: one hart per fetch source cannot be passed over at its own
// source, so the pattern needs the four harts of server-main.
class idscp_top_itcm_fair_test extends idscp_top_sys_test;

  // itcm_fair_test.h
  localparam word_t FairEntry = 32'h0000_0C00;
  localparam word_t FairWord = 32'h0010_0100;
  localparam int unsigned FairAddi = 12;
  localparam int unsigned FairHart = 4;
  localparam int unsigned AuxCmd = 0;
  localparam int unsigned AuxRestarts = 1;
  localparam word_t CmdRestart = 32'h0000_0101;  // sequence 1, restart
  localparam word_t CmdStop = 32'h0000_0202;  // sequence 2, stop
  // Windows.
  localparam longint unsigned Window = 5000;
  localparam int unsigned NumWindows = 8;
  localparam int unsigned RestartWindow = 4;
  localparam longint unsigned StartLimit = 60000;  // boot release to hart 4's first record
  localparam longint unsigned StopLimit = 20000;  // stop command to the verdict
  // Bounds (see the header).
  localparam int unsigned NumHarts = 4;
  localparam int unsigned StarveLimit = 16;
  localparam int unsigned SelCycles = StarveLimit + 7;
  localparam int unsigned LoopInsns = FairAddi + 2;
  localparam int unsigned LoopBlocks = 7 + 2;
  localparam int unsigned RedirectCycles = 16;
  localparam int unsigned IterCycles = LoopBlocks * NumHarts * SelCycles + NumHarts * LoopInsns +
      StarveLimit + 3 + RedirectCycles;
  localparam int unsigned SpinCycles = 3 * NumHarts * SelCycles + NumHarts + RedirectCycles;
  localparam longint unsigned WalkCycles = 31;

  // Retire records, counted by watch_retire().
  int unsigned recs[MaxHarts];
  longint unsigned first4_cycle;
  bit seen4;
  int unsigned stores4;  // hart 4's stores since its last start (a record at the entry)
  word_t last_store4;
  int unsigned bad_store4;
  bit watching;

  function new(string name, idscp_top_env env);
    super.new(name, env);
  endfunction

  virtual function void configure();
    if (env.cfg.num_cmp_harts != NumHarts)
      idscp_report::fatal(
          name, $sformatf(
          "runs with %0d compute harts only, not %0d", NumHarts, env.cfg.num_cmp_harts));
    cc_prog   = "itcm_fair_cc";
    cmp_prog  = "itcm_fair_cmp";
    cmp_entry = FairEntry;
    hart_mask = 32'h1E;
  endfunction

  // Counts the compute records per hart and follows hart 4's stores.
  task watch_retire();
    idscp_pkg::retire_t r;
    while (watching) begin
      @(env.mon.vif.cb);
      r = env.mon.vif.cb.cmp;
      if (!env.mon.vif.cb.rst_n || r.valid !== 1'b1) continue;
      recs[r.hart]++;
      if (r.hart != FairHart) continue;
      if (!seen4) begin
        seen4 = 1'b1;
        first4_cycle = env.cycle();
      end
      if (r.pc == FairEntry) stores4 = 0;
      if (!r.trap && r.mem_valid && r.mem_write && r.mem_addr == FairWord) begin
        stores4++;
        last_store4 = r.mem_wdata;
        if (r.mem_wdata != word_t'(FairAddi * stores4) && bad_store4++ == 0)
          idscp_report::error(name, $sformatf(
                              "hart 4 store %0d since its start wrote %0d, expected %0d",
                              stores4,
                              r.mem_wdata,
                              FairAddi * stores4
                              ));
      end
    end
  endtask

  // Cycles of [lo, hi) inside [ws, we).
  static function longint unsigned overlap(longint unsigned ws, longint unsigned we,
                                           longint unsigned lo, longint unsigned hi);
    longint unsigned a = (ws > lo) ? ws : lo;
    longint unsigned b = (we < hi) ? we : hi;
    return (b > a) ? b - a : 0;
  endfunction

  task run_once(bit with_restart);
    int unsigned base[MaxHarts];
    int unsigned n[MaxHarts];
    longint unsigned ws;
    longint unsigned we;
    longint unsigned dead;
    longint unsigned deadline;
    int unsigned bound4;
    int unsigned bound_spin = int'(Window / SpinCycles);
    string what = "undisturbed run";
    word_t v;
    if (with_restart) what = "run with a restart of hart 4";
    foreach (recs[h]) recs[h] = 0;
    seen4 = 1'b0;
    stores4 = 0;
    last_store4 = '0;
    bad_store4 = 0;
    rc_probe_clear();
    reset_and_boot();
    watching = 1'b1;
    fork
      watch_retire();
    join_none
    deadline = env.cycle() + StartLimit;
    while (!seen4 && env.cycle() < deadline) env.wait_cycles(1);
    if (!seen4) begin
      idscp_report::error(name, $sformatf(
                          "%s: hart 4 retired nothing in %0d cycles", what, StartLimit));
      watching = 1'b0;
      return;
    end
    foreach (base[h]) base[h] = recs[h];
    for (int unsigned w = 0; w < NumWindows; w++) begin
      ws = first4_cycle + Window * w;
      we = ws + Window;
      if (with_restart && w == RestartWindow)
        rc_host_mbox_write(this, AuxBase + 4 * AuxCmd, CmdRestart);
      while (env.cycle() < we) env.wait_cycles(1);
      foreach (n[h]) begin
        n[h] = recs[h] - base[h];
        base[h] = recs[h];
      end
      dead = 0;
      if (rc_probe_restarts[FairHart] != 0)
        dead = overlap(
            ws, we, rc_probe_qreq_cycle[FairHart], rc_probe_restart_cycle[FairHart] + WalkCycles + 1
        );
      bound4 = LoopInsns * int'((Window - dead) / IterCycles);
      $display("%s, window %0d (cycles %0d to %0d): records of harts 1..4 %0d %0d %0d %0d", what,
               w, ws, we - 1, n[1], n[2], n[3], n[4]);
      void'(idscp_report::check(
          n[FairHart] >= bound4,
          name,
          $sformatf(
              "%s, window %0d: hart 4 retired %0d records in %0d cycles, bound %0d",
              what,
              w,
              n[FairHart],
              Window,
              bound4)
      ));
      for (int unsigned h = 1; h < FairHart; h++) begin
        void'(idscp_report::check(
            n[h] >= bound_spin,
            name,
            $sformatf(
                "%s, window %0d: hart %0d retired %0d records in %0d cycles, bound %0d",
                what,
                w,
                h,
                n[h],
                Window,
                bound_spin)
        ));
      end
    end
    rc_host_mbox_write(this, AuxBase + 4 * AuxCmd, CmdStop);
    deadline = env.cycle() + StopLimit;
    while (!env.sb.cc_status_seen && env.cycle() < deadline) env.wait_cycles(1);
    env.wait_cycles(drain_cycles);
    watching = 1'b0;
    void'(idscp_report::check(
        env.sb.cc_status_seen && env.sb.cc_status_value == CcPass,
        name,
        $sformatf(
            "%s: control-core verdict %0d 0x%0h (1 = pass)",
            what,
            env.sb.cc_status_seen,
            env.sb.cc_status_value)
    ));
    read_word(AuxBase + 4 * AuxRestarts, v);
    void'(idscp_report::check(
        v == word_t'(with_restart) && rc_probe_restarts[FairHart] == int'(with_restart),
        name,
        $sformatf(
            "%s: %0d restarts of hart 4 by the firmware, %0d restart pulses, expected %0d",
            what,
            v,
            rc_probe_restarts[FairHart],
            with_restart)
    ));
    read_word(FairWord, v);
    void'(idscp_report::check(
        stores4 != 0 && v == last_store4 && v == word_t'(FairAddi * stores4),
        name,
        $sformatf(
            "%s: DTCM word 0x%08h holds %0d; hart 4's last store %0d, %0d stores since its start",
            what,
            FairWord,
            v,
            last_store4,
            stores4)
    ));
    if (with_restart) begin
      print_figure("hart 4 restart, RESTART write to the restart pulse",
                   rc_probe_restart_cycle[FairHart] - rc_probe_qreq_cycle[FairHart] + 1, "cycles");
    end
    print_figure($sformatf("%s, hart 4 records in %0d cycles", what, Window * NumWindows),
                 recs[FairHart], "records");
  endtask

  virtual task body();
    run_once(1'b0);
    run_once(1'b1);
  endtask

endclass
