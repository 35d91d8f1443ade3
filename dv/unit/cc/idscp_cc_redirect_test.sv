// idscp_cc_redirect_test: every redirect source of the control core with the fetch queue empty,
// half full and full, behind a DIV and behind a run of loads (programs of
// idscp_cc_redirect_progs): JAL, backward and forward branches taken and not taken, JALR and
// their compressed forms, from the ITCM and from external memory, JALR between the two fetch
// ports, traps (illegal instruction, ECALL, a load access fault from a locked PMP entry, a trap
// right after an mtvec write), MRET, FENCE.I after a store that replaces the next instruction,
// a PMP write that denies the next fetch, a local interrupt raised by the bench at six delays,
// and debug halts at six delays with a resume at the halted pc or at a dpc written through the
// abstract access. Each program runs with ideal responders, then with random back-pressure and
// latency (suffix _bp). Every retire record is compared with the reference model and the final
// memory images too (idscp_cc_env); the exceptions and interrupts taken must be the planned
// ones. The debug driver checks each halt: within HaltMaxCycles of the request (a DIV in
// execute is completed first), cause halt request, dpc equal to the model's next pc; after a
// dpc write the model continues at the new dpc. A third pass runs the control and trap
// programs with a single-bit error in the raw TCM word of every load of their data area (suffix
// _flip: replays under each queue state) and the trap and fetch programs with a fetch port that
// grants in one cycle of five (the data port at full rate), with the same raw-word errors (suffix
// _slow: the queue drains, so redirects and replays also meet it empty), and the control and
// fetch programs with one grant in twenty (suffix _starved).
// The core's cover properties (idscp_cc_core, Cov*) count every redirect source against the
// fetch queue's occupancy at the redirect; make coverage reports the bins reached.
// Plusarg +cc_prog=<name> runs only that program.
class idscp_cc_redirect_test extends idscp_dv_pkg::idscp_test;

  // A halt waits for a started DIV (35 cycles in execute) and for a TCM access in flight.
  localparam int unsigned HaltMaxCycles = 40;
  localparam int unsigned AccDoneCycles = 2;
  localparam int unsigned SettleCycles = 4;
  localparam logic [11:0] CsrDpc = 12'h7B1;
  localparam int NumStates = idscp_cc_redirect_progs::NumStates;

  idscp_cc_env env;
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned halts = 0;
  int unsigned dpc_moves = 0;

  function new(idscp_cc_env env);
    super.new("cc_redirect");
    this.env = env;
  endfunction

  // Abstract CSR access while halted; returns the read data.
  task dbg_csr(bit write, logic [31:0] wdata, output logic [31:0] rdata);
    virtual idscp_cc_ctrl_if c = env.cvif;
    c.dbg_req.acc_valid = 1'b1;
    c.dbg_req.acc_csr   = 1'b1;
    c.dbg_req.acc_write = write;
    c.dbg_req.acc_addr  = CsrDpc;
    c.dbg_req.acc_wdata = wdata;
    @(negedge c.clk_i);
    c.dbg_req.acc_valid = 1'b0;
    c.dbg_req.acc_write = 1'b0;
    repeat (AccDoneCycles - 1) @(negedge c.clk_i);
    if (c.dbg_rsp.acc_done !== 1'b1 || c.dbg_rsp.acc_error !== 1'b0) begin
      idscp_dv_pkg::idscp_report::error(
          name, $sformatf("dpc %s: no acc_done or an error", write ? "write" : "read"));
    end
    rdata = c.dbg_rsp.acc_rdata;
  endtask

  // Halts the core after each planned retirement pc (once each), checks the halt and resumes.
  task halt_driver(idscp_cc_redirect_progs rp);
    virtual idscp_cc_ctrl_if c = env.cvif;
    bit done[$];
    foreach (rp.halt_pc[i]) done.push_back(1'b0);
    // The program has started once the scoreboard is enabled for it.
    wait (env.sb.enabled && !env.sb.done);
    while (!env.sb.done) begin
      int k = -1;
      @(negedge c.clk_i);
      if (c.rst_n !== 1'b1 || c.retire.valid !== 1'b1 || c.retire.trap) continue;
      foreach (rp.halt_pc[i]) if (!done[i] && rp.halt_pc[i] == c.retire.pc) k = i;
      if (k < 0) continue;
      done[k] = 1'b1;
      repeat (rp.halt_delay[k]) @(negedge c.clk_i);
      begin
        int unsigned lat = 0;
        logic [31:0] dpc;
        c.dbg_req.halt_req = 1'b1;
        while (c.dbg_rsp.halted !== 1'b1 && lat < 1000) begin
          @(negedge c.clk_i);
          lat++;
        end
        c.dbg_req.halt_req = 1'b0;
        halts++;
        if (lat > HaltMaxCycles) begin
          idscp_dv_pkg::idscp_report::error(
              name, $sformatf("halt %0d took %0d cycles (bound %0d)", k, lat, HaltMaxCycles));
        end
        if (c.dbg_rsp.halt_cause !== idscp_riscv_pkg::DBG_CAUSE_HALTREQ) begin
          idscp_dv_pkg::idscp_report::error(name, $sformatf("halt cause %0d", c.dbg_rsp.halt_cause
                                            ));
        end
        repeat (SettleCycles) @(negedge c.clk_i);
        dbg_csr(1'b0, '0, dpc);
        if (!env.sb.done && dpc !== env.model.pc) begin
          idscp_dv_pkg::idscp_report::error(
              name, $sformatf("halt %0d: dpc 0x%08h, model next pc 0x%08h", k, dpc, env.model.pc));
        end
        if (rp.halt_dpc[k] != 0 && !env.sb.done) begin
          logic [31:0] unused;
          dbg_csr(1'b1, rp.halt_dpc[k], unused);
          env.model.pc = rp.halt_dpc[k];
          dpc_moves++;
        end
        c.dbg_req.resume_req = 1'b1;
        @(negedge c.clk_i);
        c.dbg_req.resume_req = 1'b0;
        if (c.dbg_rsp.halted !== 1'b0) begin
          idscp_dv_pkg::idscp_report::error(name, "still halted after resume");
        end
      end
    end
    foreach (done[i]) begin
      if (!done[i]) begin
        idscp_dv_pkg::idscp_report::error(
            name, $sformatf("halt %0d: trigger pc 0x%08h never retired", i, rp.halt_pc[i]));
      end
    end
  endtask

  // Exceptions each program takes: per queue state, redirect_trap an illegal instruction, an
  // ECALL, a load access fault and the ECALL behind the mtvec write; redirect_fetch the denied
  // fetch.
  function int unsigned exp_exceptions(string pname);
    if (pname.substr(0, 12) == "redirect_trap") return 4 * NumStates;
    if (pname.substr(0, 13) == "redirect_fetch") return NumStates;
    return 0;
  endfunction

  // Data area of the programs' loads (x10 and the offsets of the prefixes).
  localparam logic [31:0] FlipLo = idscp_cc_redirect_progs::Dtcm + 32'h100;
  localparam logic [31:0] FlipHi = idscp_cc_redirect_progs::Dtcm + 32'h140;
  localparam int unsigned SlowFetchReadyPct = 20;
  localparam int unsigned StarvedFetchReadyPct = 5;

  virtual task run();
    string only = "";
    void'($value$plusargs("cc_prog=%s", only));
    for (int pass = 0; pass < 3; pass++) begin
      idscp_cc_redirect_progs rp = new(env.cfg);
      idscp_cc_program q[$];
      if (pass < 2) begin
        q.push_back(rp.ctl());
        q.push_back(rp.rvc());
        q.push_back(rp.ctl(idscp_cc_redirect_progs::ExtCode));
        q.push_back(rp.rvc(idscp_cc_redirect_progs::ExtCode));
        q.push_back(rp.ports());
        q.push_back(rp.traps());
        q.push_back(rp.fetch());
        q.push_back(rp.irq());
        q.push_back(rp.dbg());
      end else begin
        q.push_back(rp.ctl());
        q.push_back(rp.traps());
        q.push_back(rp.traps());
        q.push_back(rp.fetch());
        q.push_back(rp.ctl());
        q.push_back(rp.fetch());
        q.push_back(rp.ctl());
        foreach (q[i]) begin
          if (i < 2) begin
            q[i].knobs.raw_flip_lo = FlipLo;
            q[i].knobs.raw_flip_hi = FlipHi;
            q[i].knobs.raw_flip_bit = 7;
            q[i].name = {q[i].name, "_flip"};
          end else begin
            // The raw-word errors too: replays while the queue is drained.
            q[i].knobs.fetch_ready_pct = (i < 5) ? SlowFetchReadyPct : StarvedFetchReadyPct;
            q[i].knobs.raw_flip_lo = FlipLo;
            q[i].knobs.raw_flip_hi = FlipHi;
            q[i].knobs.raw_flip_bit = 9;
            q[i].name = {q[i].name, (i < 5) ? "_slow" : "_starved"};
          end
        end
      end
      foreach (q[i]) begin
        bit ok;
        if (pass == 1) begin
          q[i].knobs.set_random_traffic();
          q[i].name = {q[i].name, "_bp"};
        end
        if (only != "" && q[i].name != only) continue;
        if (q[i].name inside {"redirect_dbg", "redirect_dbg_bp"}) begin
          fork
            env.run_program(q[i], 0, ok);
            halt_driver(rp);
          join
        end else begin
          env.run_program(q[i], 0, ok);
        end
        if (env.sb.num_exceptions != exp_exceptions(q[i].name)) begin
          idscp_dv_pkg::idscp_report::error(name, $sformatf(
                                            "%s: %0d exceptions taken, %0d planned",
                                            q[i].name,
                                            env.sb.num_exceptions,
                                            exp_exceptions(
                                                q[i].name
                                            )
                                            ));
          ok = 0;
        end
        if (env.sb.num_irqs != q[i].irq_plan.size()) begin
          idscp_dv_pkg::idscp_report::error(name, $sformatf(
                                            "%s: %0d interrupts taken, %0d raised",
                                            q[i].name,
                                            env.sb.num_irqs,
                                            q[i].irq_plan.size()
                                            ));
          ok = 0;
        end
        if (ok) passed++;
        else failed++;
      end
    end
    idscp_dv_pkg::idscp_report::info(
        name, $sformatf("debug halts: %0d, resumed at a new dpc: %0d", halts, dpc_moves));
    if (only == "" && (halts == 0 || dpc_moves == 0)) begin
      idscp_dv_pkg::idscp_report::error(name, "no debug halt or no dpc write performed");
    end
  endtask

  virtual function void report();
    idscp_dv_pkg::idscp_report::info(name, $sformatf(
                                     "%0d programs passed, %0d failed", passed, failed));
  endfunction

endclass
