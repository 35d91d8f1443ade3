// idscp_top_rand_mt_test: random instruction programs on every compute hart at once
// (dv/tests/gen_rand_prog.py --harts, fixed seeds; each hart its own random stream, DTCM block,
// external and device windows, a shared read-only table) while the control core runs a random
// firmware (--intc: random source priorities and edge modes, software interrupts of the compute
// harts, interrupts of its own with a handler that saves what it uses) that starts all compute
// harts from external memory. The compute streams trap (ECALL, EBREAK, illegal encodings,
// misaligned loads, stores, AMOs and LR, loads and stores to a hole, loads from the AXI error
// ranges below, a jump into a hole) through a handler that logs the cause and continues. Runs 1 and
// 2 also take interrupts on every compute hart: external interrupts from the interrupt agent
// (bursts of requests on random sources) through the interrupt controller (claim and complete in
// the handler), the timer (the handler moves MTIMECMP ahead) and software interrupts (MSIP, raised
// by the hart itself and by the control core). Every run has its own AXI profile. Each hart's
// retire stream is compared with the reference model and with Spike (one Spike process per hart;
// exceptions resynchronized, interrupt handlers compared with the model only, SC outcomes that
// differ only through Spike's quantum or an interrupt tolerated: see idscp_top_retire_sb); the DTCM
// blocks are read back through the subordinate.
class idscp_top_rand_mt_test extends idscp_top_rand_test;

  // Load error ranges of the compute programs (ERR_LOAD_ADDRS in gen_rand_prog.py).
  localparam word_t ErrSlverr = 32'h8020_0000;
  localparam word_t ErrDecerr = 32'h8020_1000;
  localparam word_t ErrPoison = 32'h8020_2000;
  localparam word_t ErrDevice = 32'h9001_0000;
  localparam word_t ErrBytes = 32'h100;
  // DTCM blocks of the compute harts (HartLayout) and of the control core.
  localparam word_t HartArea = 32'h0010_0000;
  localparam int unsigned HartAreaBytes = 512;
  localparam word_t CcArea = 32'h0010_0A00;
  localparam int unsigned CcAreaBytes = 512;
  localparam word_t CcStack = 32'h0010_0F00;
  localparam int unsigned CcStackBytes = 256;
  // Interrupt bursts: BurstEvents requests (levels and pulses on random sources, one every 1 to
  // GapCycles cycles), then QuietCycles to twice that without any, so that handlers do not
  // starve the random streams. Each change of a line falls 0.1 to 2.3 ns after a rising edge of
  // clk_core (period 2.5 ns) and lasts whole periods, so no change coincides with an edge (see
  // irq_bursts()).
  localparam int unsigned BurstEvents = 12;
  localparam int unsigned GapCycles = 8;
  localparam int unsigned QuietCycles = 1000;
  localparam int unsigned ClkPs = 2500;
  localparam int unsigned PhaseMinPs = 100;
  localparam int unsigned PhaseSpanPs = 2200;

  bit irq_run[$];  // per run: interrupt bursts on
  int unsigned num_levels = 0;  // level requests of the bursts (the agent counts the pulses)
  int unsigned irq_epoch = 0;  // ends the burst loop of an earlier run

  function new(string name, idscp_top_env env);
    super.new(name, env);
  endfunction

  virtual function void configure();
    int unsigned n = env.cfg.num_cmp_harts;
    int unsigned mask = ((1 << n) - 1) << 1;
    string fw = (n == 4) ? "rand_cc_mt4_" : "rand_cc_mt2_";
    if (n != 2 && n != 4) idscp_report::fatal(name, $sformatf("no firmware for %0d harts", n));
    add_error(ErrSlverr, ErrBytes, AXI_ERR_SLVERR);
    add_error(ErrDecerr, ErrBytes, AXI_ERR_DECERR);
    add_error(ErrPoison, ErrBytes, AXI_ERR_POISON);
    add_error(ErrDevice, ErrBytes, AXI_ERR_SLVERR);
    add_run({fw, "1"}, "rand_mt_1", CmpEntryExt, mask, 0);
    irq_run.push_back(1'b0);
    add_run({fw, "2"}, "rand_mt_2", CmpEntryExt, mask, 1);
    irq_run.push_back(1'b1);
    add_run({fw, "3"}, "rand_mt_3", CmpEntryExt, mask, 2);
    irq_run.push_back(1'b1);
    foreach (runs[i]) begin
      add_check(i, HartArea, HartAreaBytes * n);
      add_check(i, CcArea, CcAreaBytes);
      add_check(i, CcStack, CcStackBytes);
    end
    env.sb.spike_sc_sync = 1'b1;
    run_cycles = 3000000;
  endfunction

  // Bursts of interrupt requests on random sources until the run ends, through the agent's
  // directed calls. The agent's own random mode changes lines at any picosecond, also in the time
  // step of a clock edge, where the interrupt controller's synchronizer assertion
  // (QIsDelayedInput, which compares all sources as one vector) can fire without a fault when
  // two sources change within one cycle and one of them on the edge; this stimulus keeps every
  // change away from the edges.
  protected task irq_bursts(int unsigned epoch);
    while (epoch == irq_epoch) begin
      for (int unsigned k = 0; k < BurstEvents && epoch == irq_epoch; k++) begin
        int unsigned line = $urandom % env.cfg.irq_sources;
        @(posedge env.sys.clk_core);
        #((PhaseMinPs + $urandom % PhaseSpanPs) * 1ps);
        if ($urandom % 2) begin
          fork
            automatic int unsigned l = line;
            automatic int unsigned hold = ClkPs * (2 + $urandom % 20);
            begin
              env.irq.set_level(l, 1'b1);
              #(hold * 1ps);
              env.irq.set_level(l, 1'b0);
            end
          join_none
          num_levels++;
        end else begin
          env.irq.pulse(line, ClkPs * (1 + $urandom % 2));
        end
        env.wait_cycles(1 + $urandom % GapCycles);
      end
      env.wait_cycles(QuietCycles + $urandom % QuietCycles);
    end
  endtask

  virtual task run_started(int unsigned i);
    irq_epoch++;
    env.irq.enabled = 1'b0;
    if (!irq_run[i]) return;
    fork
      automatic int unsigned epoch = irq_epoch;
      irq_bursts(epoch);
    join_none
  endtask

  virtual task run_finished(int unsigned i);
    irq_epoch++;
    idscp_report::info(
        name, $sformatf(
        "run %0d: %0d level requests and %0d pulses so far", i, num_levels, env.irq.num_pulses));
  endtask

endclass
