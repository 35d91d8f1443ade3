// idscp_cc_directed_test: runs every directed program of idscp_cc_dir_progs in one simulation,
// first with ideal responders, then again with random back-pressure and latency. Then it runs
// the cycle-measurement programs (ideal responders) and prints the cycles per instruction of
// each class, and finally runs TCM programs while a debug driver halts the core at irregular
// intervals: the halt must take effect within HaltMaxCycles of halt_req (no access other than
// TCM in flight, ideal responders), or within MulDivHaltCycles when it follows a multiply/divide
// that had started (the last record before the halt is one), dpc must be the model's next pc, and
// after resume the program continues and must still match the model. The multiply/divide program
// runs once more with a halt every HaltGapMulDiv cycles after each resume, less than a multiply
// or divide takes: it must still finish. Plusarg +cc_prog=<name> runs only the program of that
// name. Last, idscp_cc_cycle_check measures the figures of the chapter's performance table and
// checks them.
class idscp_cc_directed_test extends idscp_dv_pkg::idscp_test;

  typedef idscp_ref_pkg::idscp_ref_hart H;

  idscp_cc_env env;
  int unsigned passed = 0;
  int unsigned failed = 0;

  function new(idscp_cc_env env);
    super.new("cc_directed");
    this.env = env;
  endfunction

  virtual task run();
    idscp_cc_dir_progs dp = new(env.cfg);
    idscp_cc_program q[$];
    string only = "";
    bit ok;
    void'($value$plusargs("cc_prog=%s", only));
    for (int pass = 0; pass < 2; pass++) begin
      q.delete();
      dp.all(q);
      foreach (q[i]) begin
        if (only != "" && q[i].name != only) continue;
        if (pass == 1) begin
          q[i].knobs.set_random_traffic();
          q[i].name = {q[i].name, "_bp"};
        end
        env.run_program(q[i], 0, ok);
        if (ok) passed++;
        else failed++;
      end
    end
    run_perf(only);
    run_halt(only);
    begin
      idscp_cc_cycle_check cc = new(env);
      cc.run(only);
      passed += cc.passed;
      failed += cc.failed;
    end
  endtask

  // Promised bound: halted is seen in the cycle after halt_req when writeback holds no data
  // access in flight and execute no multiply/divide that has started; a TCM access in flight
  // (ideal responders) delays it by at most 3 cycles. A started multiply/divide is finished
  // first: it has spent at least one of its 35 execute cycles (the unit's latency), completes in
  // writeback and the core halts after it, so halted is seen at most 35 cycles after halt_req.
  localparam int unsigned HaltMaxCycles = 4;
  localparam int unsigned HaltIdleCycles = 1;
  localparam int unsigned MulDivHaltCycles = 35;
  // Abstract access: acc_done pulses two cycles after acc_valid (request registered at the port,
  // response registered in writeback).
  localparam int unsigned AccDoneCycles = 2;
  // Halt gap of the multiply/divide run: shorter than one multiply/divide (35 cycles in execute).
  localparam int unsigned HaltGapMulDiv = 20;

  int unsigned halt_count;
  int unsigned halt_worst;
  int unsigned halt_fast;
  int unsigned halt_after_md;

  // Halts the core every few cycles (the irregular gaps, or every gap cycles when gap is not
  // 0) until the program has ended; checks latency, cause and dpc.
  task halt_driver(int unsigned gap = 0);
    int unsigned gaps[7] = '{23, 41, 67, 19, 97, 31, 53};
    int unsigned k = 0;
    virtual idscp_cc_ctrl_if c = env.cvif;
    forever begin
      int unsigned lat = 0;
      repeat (gap != 0 ? gap : gaps[k%7]) @(negedge c.clk_i);
      k++;
      if (env.sb.done) break;
      c.dbg_req.halt_req = 1'b1;
      while (c.dbg_rsp.halted !== 1'b1 && lat < 1000) begin
        @(negedge c.clk_i);
        lat++;
      end
      c.dbg_req.halt_req = 1'b0;
      halt_count++;
      if (lat > halt_worst) halt_worst = lat;
      if (lat <= HaltIdleCycles) halt_fast++;
      if (c.dbg_rsp.halt_cause !== idscp_riscv_pkg::DBG_CAUSE_HALTREQ) begin
        idscp_dv_pkg::idscp_report::error(name, $sformatf("halt cause %0d", c.dbg_rsp.halt_cause));
      end
      // Let the last retire records reach the scoreboard, then check the latency (a long one
      // only after a multiply/divide) and read dpc.
      repeat (4) @(negedge c.clk_i);
      if (lat > HaltMaxCycles) begin
        bit after_md = !env.sb.done && (env.model.last_class == H::CLS_MUL ||
                                        env.model.last_class == H::CLS_DIV);
        if (after_md) halt_after_md++;
        if (!after_md || lat > MulDivHaltCycles) begin
          idscp_dv_pkg::idscp_report::error(name, $sformatf(
                                            "halt took %0d cycles (bound %0d, %0d after a %s)",
                                            lat,
                                            HaltMaxCycles,
                                            MulDivHaltCycles,
                                            "multiply/divide"
                                            ));
        end
      end
      // Abstract read of dpc: the command is driven with the acc_valid pulse only (the core
      // must capture it), acc_done is due AccDoneCycles cycles after acc_valid and not before.
      c.dbg_req.acc_valid = 1'b1;
      c.dbg_req.acc_csr   = 1'b1;
      c.dbg_req.acc_write = 1'b0;
      c.dbg_req.acc_addr  = 12'h7B1;
      @(negedge c.clk_i);
      c.dbg_req.acc_valid = 1'b0;
      c.dbg_req.acc_csr   = 1'b0;
      c.dbg_req.acc_addr  = 12'h000;
      for (int unsigned w = 1; w < AccDoneCycles; w++) begin
        if (c.dbg_rsp.acc_done !== 1'b0) begin
          idscp_dv_pkg::idscp_report::error(name, $sformatf(
                                            "dpc read: acc_done %0d cycles after acc_valid", w));
        end
        @(negedge c.clk_i);
      end
      if (c.dbg_rsp.acc_done !== 1'b1 || c.dbg_rsp.acc_error !== 1'b0) begin
        idscp_dv_pkg::idscp_report::error(
            name, $sformatf(
            "dpc read: no acc_done or acc_error %0d cycles after acc_valid", AccDoneCycles));
      end else if (!env.sb.done && c.dbg_rsp.acc_rdata !== env.model.pc) begin
        idscp_dv_pkg::idscp_report::error(
            name, $sformatf("dpc 0x%08h, model next pc 0x%08h", c.dbg_rsp.acc_rdata, env.model.pc));
      end
      c.dbg_req.resume_req = 1'b1;
      @(negedge c.clk_i);
      c.dbg_req.resume_req = 1'b0;
      if (c.dbg_rsp.halted !== 1'b0) begin
        idscp_dv_pkg::idscp_report::error(name, "still halted after resume");
      end
    end
  endtask

  task run_halt(string only);
    idscp_cc_dir_progs dp = new(env.cfg);
    idscp_cc_program q[$];
    bit ok;
    q.push_back(dp.alu());
    q.push_back(dp.branches());
    q.push_back(dp.muldiv());
    q.push_back(dp.ldst("ldst_dtcm", 32'h0010_0040));
    q.push_back(dp.crc32("crc32_itcm", 32'h0000_0100, 32'h0010_0400, 64));
    q.push_back(dp.muldiv());
    halt_count = 0;
    halt_worst = 0;
    halt_fast = 0;
    halt_after_md = 0;
    foreach (q[i]) begin
      int unsigned gap = (i == q.size() - 1) ? HaltGapMulDiv : 0;
      q[i].name = {q[i].name, gap != 0 ? $sformatf("_halt%0d", gap) : "_halt"};
      if (only != "" && q[i].name != only) continue;
      fork
        env.run_program(q[i], 0, ok);
        halt_driver(gap);
      join
      if (ok) passed++;
      else failed++;
    end
    idscp_dv_pkg::idscp_report::info(name, $sformatf(
                                     {
                                       "debug halts: %0d, %0d within %0d cycle, %0d after a",
                                       " multiply/divide, worst %0d cycles"
                                     },
                                     halt_count,
                                     halt_fast,
                                     HaltIdleCycles,
                                     halt_after_md,
                                     halt_worst
                                     ));
    if (halt_count == 0 && only == "") begin
      idscp_dv_pkg::idscp_report::error(name, "no debug halt performed");
    end
  endtask

  // Cycles per instruction of each measured class: (retire cycle of perf_end - retire cycle of
  // perf_begin - 1) / perf_count; the 1 is the closing single-cycle ALU instruction.
  task run_perf(string only);
    idscp_cc_dir_progs dp = new(env.cfg);
    idscp_cc_program q[$];
    string tbl = "";
    bit ok;
    dp.perf_all(q);
    foreach (q[i]) begin
      longint unsigned cyc;
      if (only != "" && q[i].name != only) continue;
      env.run_program(q[i], 0, ok);
      if (ok) passed++;
      else failed++;
      if (env.sb.perf_begin_cycle == 0 || env.sb.perf_end_cycle <= env.sb.perf_begin_cycle) begin
        idscp_dv_pkg::idscp_report::error(name, {q[i].name, ": measurement labels not retired"});
        continue;
      end
      cyc = env.sb.perf_end_cycle - env.sb.perf_begin_cycle - 1;
      tbl = {
        tbl,
        $sformatf(
            "\n  %-18s %3d instr %4d cycles %6.2f cycles/instr",
            q[i].perf_class,
            q[i].perf_count,
            cyc,
            real'(cyc) / q[i].perf_count
        )
      };
    end
    idscp_dv_pkg::idscp_report::info(name, {"cycles per instruction class:", tbl});
  endtask

  virtual function void report();
    idscp_dv_pkg::idscp_report::info(name, $sformatf(
                                     "%0d programs passed, %0d failed", passed, failed));
  endfunction

endclass
