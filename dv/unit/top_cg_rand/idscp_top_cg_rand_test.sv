// idscp_top_cg_rand_test: random programs with harts that sleep and wake often, under the clock
// gates. Every compute hart runs a random stream (dv/tests/gen_rand_prog.py --harts --traps
// --sleep, from cacheable external memory: divides, cached loads and stores in three windows,
// AMOs, traps) with sleep slots: WFI with mstatus.MIE clear and mie.MSIE and MTIE set, woken
// without a trap by its timer or its software interrupt. The firmware (--waker) runs a short
// random stream of its own, then a wake loop until every hart is done: it arms harts' timer
// compares a few cycles ahead, raises their MSIPs and clears the RUN bits of some harts for a few
// cycles. Run 1: rand_cg_1, AXI timing profile 0. Run 2: rand_cg_2, whose harts also take
// external, timer and software interrupts (the interrupt agent's bursts, as in top_rand_mt),
// timing profile 2 (20 to 60 cycles). Every hart's retire stream is compared with the reference
// model and with Spike (the sleep slots pass in Spike, whose own timer interrupt is pending: the
// design's sleep is invisible to the commit log), the DTCM areas are read back (base test). An
// APB read of the debug module's ID every 5,000 cycles (value checked) opens the debug blocks.
// With the gates, every 2,000 cycles a D-cache invalidate-all (DC_CTRL[2], through the AXI
// subordinate) followed by 600 cycles of slow memory (every read answered 300 cycles after its
// AR) makes the harts that run miss together and hold their fills: the streams alone miss seldom
// (the first MSHR entry's gate opens about once in 500 cycles) and never four times at once, and
// only four fills at once open the fill-buffer gate of the fourth entry (the lowest free entry
// is allocated). The programs' cacheable segment is write-through, so no line is dirty and the
// invalidation is invisible to the retire streams (a fill in flight is not installed); the slow
// reads stay far below the AXI manager's response time-out (4,096 cycles at reset).
// Checks of this test beyond the base test's:
//  cg_activity  every hart slept (WFI records) and was held by its run bit (run-bit falls) in
//               every run, and the divider started; every invalidation write answered OKAY;
//  cg_cover     (server-main) every gate of the complex was closed in some cycle and opened again
//               after a closed cycle, so that the comparison ran with every gate switching;
//  the probes' continuous checks cell and rf_write (every register write of a compute hart in a
//  cycle with an edge of its register-file clock).
// In bring-up (no clock gate) the functional part runs the same, without the invalidations and
// the slow-memory windows (the programs for two harts).
// Faults this test catches: any enable that misses a write of its flops (the retire streams
// against the model and Spike, rf_write), an enable that never falls (cg_cover).
class idscp_top_cg_rand_test extends idscp_top_rand_mt_test;

  localparam int unsigned ApbEvery = 5000;
  localparam word_t DmIdValue = 32'h1D5C_D000;
  localparam int unsigned InvalEvery = 2000;
  localparam int unsigned SlowWindow = 600;
  localparam int unsigned SlowLatency = 300;
  localparam word_t DcCtrlAddr = idscp_pkg::SharedRegBase + 32'h3000 +
      word_t'(idscp_regmap_pkg::STATUS_DC_CTRL);
  // D-cache and prefetch enables kept set (the reset value), invalidate all.
  localparam word_t DcCtrlInval = 32'h7;

  int unsigned apb_epoch = 0;
  int unsigned apb_reads = 0;
  int unsigned apb_bad = 0;
  int unsigned inval_writes = 0;
  int unsigned inval_bad = 0;
  bit slow_on = 1'b0;  // the AXI memory's read latency is SlowLatency
  int unsigned act_checks = 0;
  int unsigned wfi0[MaxHarts];
  int unsigned falls0[MaxHarts];
  int unsigned divs0;

  function new(string name, idscp_top_env env);
    super.new(name, env);
  endfunction

  virtual function void configure();
    int unsigned n = env.cfg.num_cmp_harts;
    int unsigned mask = ((1 << n) - 1) << 1;
    string fw = (n == 4) ? "rand_cc_cg4_" : "rand_cc_cg2_";
    if (n != 2 && n != 4) idscp_report::fatal(name, $sformatf("no firmware for %0d harts", n));
    add_error(ErrSlverr, ErrBytes, AXI_ERR_SLVERR);
    add_error(ErrDecerr, ErrBytes, AXI_ERR_DECERR);
    add_error(ErrPoison, ErrBytes, AXI_ERR_POISON);
    add_error(ErrDevice, ErrBytes, AXI_ERR_SLVERR);
    add_run({fw, "1"}, "rand_cg_1", CmpEntryExt, mask, 0);
    irq_run.push_back(1'b0);
    add_run({fw, "2"}, "rand_cg_2", CmpEntryExt, mask, 2);
    irq_run.push_back(1'b1);
    foreach (runs[i]) begin
      add_check(i, HartArea, HartAreaBytes * n);
      add_check(i, CcArea, CcAreaBytes);
      add_check(i, CcStack, CcStackBytes);
    end
    env.sb.spike_sc_sync = 1'b1;
    run_cycles = 3000000;
    cg_clear_stats();
    cg_probe_on = 1'b1;
  endfunction

  protected task apb_reads_loop(int unsigned epoch);
    while (epoch == apb_epoch) begin
      word_t v;
      env.wait_cycles(ApbEvery + $urandom % 64);
      if (epoch != apb_epoch) break;
      env.apb.read(12'h000, v);
      apb_reads++;
      if (v != DmIdValue) apb_bad++;
    end
  endtask

  // D-cache invalidations and slow-memory windows of the run with epoch epoch (with the gates
  // only: they serve cg_cover). The run's read latencies are restored at the end of each window,
  // and at once when the run ends (run_finished waits for it).
  protected task inval_loop(int unsigned epoch);
    while (CgOn && epoch == apb_epoch) begin
      idscp_axi_pkg::axi_resp_e resp;
      int unsigned lat_min;
      int unsigned lat_max;
      env.wait_cycles(InvalEvery + $urandom % 64);
      if (epoch != apb_epoch) break;
      lat_min = env.axi_mem.rd_lat_min;
      lat_max = env.axi_mem.rd_lat_max;
      env.axi_mem.rd_lat_min = SlowLatency;
      env.axi_mem.rd_lat_max = SlowLatency;
      slow_on = 1'b1;
      env.host.write32(DcCtrlAddr, DcCtrlInval, resp);
      inval_writes++;
      if (resp != idscp_axi_pkg::AXI_RESP_OKAY) inval_bad++;
      for (int unsigned c = 0; c < SlowWindow && epoch == apb_epoch; c++) env.wait_cycles(1);
      env.axi_mem.rd_lat_min = lat_min;
      env.axi_mem.rd_lat_max = lat_max;
      slow_on = 1'b0;
    end
  endtask

  virtual task run_started(int unsigned i);
    super.run_started(i);
    for (int unsigned h = 0; h < CgN; h++) begin
      wfi0[h]   = cg_wfi_count[h];
      falls0[h] = cg_run_falls[h];
    end
    divs0 = cg_div_starts;
    apb_epoch++;
    fork
      automatic int unsigned e = apb_epoch;
      apb_reads_loop(e);
      inval_loop(e);
    join_none
  endtask

  virtual task run_finished(int unsigned i);
    super.run_finished(i);
    apb_epoch++;
    while (slow_on) env.wait_cycles(1);
    for (int unsigned h = 0; h < CgN; h++) begin
      act_checks++;
      void'(idscp_report::check(
          cg_wfi_count[h] > wfi0[h] && cg_run_falls[h] > falls0[h],
          name,
          $sformatf(
              "check cg_activity: run %0d, hart %0d: %0d WFI records, %0d run-bit falls",
              i,
              h + 1,
              cg_wfi_count[h] - wfi0[h],
              cg_run_falls[h] - falls0[h])
      ));
      idscp_report::info(name, $sformatf(
                         "run %0d, hart %0d: %0d WFI records, %0d run-bit falls",
                         i,
                         h + 1,
                         cg_wfi_count[h] - wfi0[h],
                         cg_run_falls[h] - falls0[h]
                         ));
    end
    act_checks++;
    void'(idscp_report::check(
        cg_div_starts > divs0, name, $sformatf("check cg_activity: run %0d: no divide started", i)
    ));
  endtask

  virtual task body();
    super.body();
    void'(idscp_report::check(
        apb_reads > 0 && apb_bad == 0,
        name,
        $sformatf(
            "check cg_activity: %0d APB reads of ID, %0d with a wrong value", apb_reads, apb_bad)
    ));
    if (CgOn) begin
      idscp_report::info(name, $sformatf("%0d D-cache invalidations", inval_writes));
      void'(idscp_report::check(
          inval_writes > 0 && inval_bad == 0,
          name,
          $sformatf(
              "check cg_activity: %0d D-cache invalidations, %0d not answered OKAY",
              inval_writes,
              inval_bad)
      ));
    end
    void'(idscp_report::check(
        act_checks > 0, name, "check cg_activity: the category ran no check"
    ));
    if (!CgOn) begin
      idscp_report::info(name, {
                         "this configuration has no clock gate (Cfg.clock_gating = 0): the gate ",
                         "coverage does not apply; the random runs and their checks ran"
                         });
      return;
    end
    for (int unsigned g = 0; g < CgGates; g++) begin
      idscp_report::info(name, $sformatf(
                         "gate %-10s closed %0d cycles, open %0d, %0d openings, longest closed %0d",
                         cg_gate_name(
                             g
                         ),
                         cg_closed[g],
                         cg_open[g],
                         cg_reopen[g],
                         cg_run_max[g]
                         ));
      void'(idscp_report::check(
          cg_closed[g] > 0 && cg_reopen[g] > 0,
          name,
          $sformatf(
              "check cg_cover: gate %s closed in %0d cycles and opened again %0d times",
              cg_gate_name(
                  g
              ),
              cg_closed[g],
              cg_reopen[g])
      ));
    end
    void'(idscp_report::check(
        cg_cell_checks > 0 && cg_cell_errors == 0,
        name,
        $sformatf(
            "check cell: %0d cycles in which a gate's edge did not follow its enable",
            cg_cell_errors)
    ));
    void'(idscp_report::check(
        cg_rf_checks > 0 && cg_rf_errors == 0,
        name,
        $sformatf(
            "check rf_write: %0d of %0d register writes without a register-file edge",
            cg_rf_errors,
            cg_rf_checks)
    ));
  endtask

endclass
