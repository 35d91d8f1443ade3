// idscp_cc_scoreboard: compares every retire record of the control core with the reference model
// stepping the same program from the same memory image. Interrupts: when the core reports an
// interrupt trap, the model's mip gets the lines that were stable for IrqStableCycles plus the
// reported one, and must take the same interrupt; an enabled, stable interrupt that the core does
// not take within IrqMaxRetires retirements is an error. Register values the model cannot know
// (counters, mip, mvoterr) are adopted from the core. An interrupt taken on a multiply/divide
// (the instruction in writeback) is an error: the core takes it on the next instruction. Counts
// cycles per instruction class.
class idscp_cc_scoreboard extends idscp_dv_pkg::idscp_scoreboard;

  localparam int unsigned IrqStableCycles = 4;
  localparam int unsigned IrqMaxRetires = 8;
  localparam int unsigned MaxMismatches = 5;  // per program, then the program is stopped
  localparam int NumClasses = idscp_ref_hart::NumClasses;

  mailbox #(idscp_cc_retire_item) in_mbx;
  idscp_ref_pkg::idscp_ref_hart model;
  idscp_cc_irq_drv irq;
  idscp_cc_program prog;
  bit enabled;
  bit done;
  bit failed;
  int unsigned prog_mismatches;
  int unsigned retired;
  int unsigned irq_wait;
  longint unsigned start_cycle;
  longint unsigned last_cycle;
  longint unsigned cls_cycles[NumClasses];
  int unsigned cls_count[NumClasses];
  int unsigned num_irqs;
  int unsigned num_exceptions;
  int unsigned num_compressed;
  bit fired[$];
  bit trace = 0;
  // Cycles of the first retirement of the program's perf_begin and perf_end labels (0: not yet).
  longint unsigned perf_begin_cycle;
  longint unsigned perf_end_cycle;

  function new(string name, mailbox#(idscp_cc_retire_item) in_mbx,
               idscp_ref_pkg::idscp_ref_hart model, idscp_cc_irq_drv irq);
    super.new(name);
    this.in_mbx = in_mbx;
    this.model = model;
    this.irq = irq;
    enabled = 0;
    trace = $test$plusargs("cc_trace");
  endfunction

  function void start(idscp_cc_program prog, longint unsigned cycle);
    this.prog = prog;
    enabled = 1;
    done = 0;
    failed = 0;
    prog_mismatches = 0;
    retired = 0;
    irq_wait = 0;
    num_irqs = 0;
    num_exceptions = 0;
    num_compressed = 0;
    start_cycle = cycle;
    last_cycle = cycle;
    foreach (cls_cycles[i]) begin
      cls_cycles[i] = 0;
      cls_count[i]  = 0;
    end
    perf_begin_cycle = 0;
    perf_end_cycle   = 0;
    fired.delete();
    foreach (prog.irq_plan[i]) fired.push_back(0);
  endfunction

  function bit cmp(logic [63:0] act, logic [63:0] exp, string what, string ctx);
    if (!compare(act, exp, what, ctx)) begin
      prog_mismatches++;
      if (prog_mismatches >= MaxMismatches) begin
        failed = 1;
        done   = 1;
        idscp_dv_pkg::idscp_report::error(name, {prog.name, ": stopped after mismatches"});
      end
      return 0;
    end
    return 1;
  endfunction

  function void check(idscp_cc_retire_item it);
    idscp_pkg::retire_t r = it.rec;
    idscp_pkg::retire_t m;
    logic [31:0] stable = irq.stable_lines(IrqStableCycles);
    int unsigned code;
    bit dut_irq = r.trap && r.cause[31];
    bit dut_we;
    string ctx;
    logic [31:0] be_mask;
    // Missed-interrupt check on the model state before this record.
    model.mip_lines = stable;
    if (!dut_irq && model.irq_pending(code)) begin
      irq_wait++;
      if (irq_wait == IrqMaxRetires) begin
        idscp_dv_pkg::idscp_report::error(name, $sformatf(
                                          {
                                            "%s: interrupt %0d enabled and pending for",
                                            " %0d retirements, not taken (pc 0x%08h)"
                                          },
                                          prog.name,
                                          code,
                                          IrqMaxRetires,
                                          r.pc
                                          ));
        prog_mismatches++;
      end
    end else begin
      irq_wait = 0;
    end
    model.mip_lines = dut_irq ? (stable | (32'h1 << r.cause[4:0])) : '0;
    model.mtime = it.cycle;
    m = model.step();
    if (trace)
      $display(
          "[%0t] TRACE %s | model pc 0x%08h insn 0x%08h", $time, it.convert2string(), m.pc, m.insn
      );
    ctx = $sformatf("%s #%0d cycle %0d pc 0x%08h insn 0x%08h", prog.name, retired, it.cycle, m.pc,
                    m.insn);
    retired++;
    if (!cmp(r.pc, m.pc, "pc", ctx)) begin
      failed = 1;
      done   = 1;
      idscp_dv_pkg::idscp_report::error(name, $sformatf("design record: %s", it.convert2string()));
      return;
    end
    void'(cmp(r.trap, m.trap, "trap", ctx));
    if (m.trap) void'(cmp(r.cause, m.cause, "cause", ctx));
    if (!(m.trap && (m.cause[31] || m.cause == idscp_riscv_pkg::EXC_INSN_ACCESS))) begin
      if (model.last_compressed) void'(cmp(r.insn[15:0], m.insn[15:0], "insn", ctx));
      else void'(cmp(r.insn, m.insn, "insn", ctx));
    end
    dut_we = r.rd_we && (r.rd != 0);
    if (cmp(dut_we, m.rd_we, "rd_we", ctx) && m.rd_we) begin
      void'(cmp(r.rd, m.rd, "rd", ctx));
      if (model.last_unpredictable) model.set_reg(m.rd, r.rd_wdata);
      else void'(cmp(r.rd_wdata, m.rd_wdata, "rd_wdata", ctx));
    end
    if (cmp(r.mem_valid, m.mem_valid, "mem_valid", ctx) && m.mem_valid) begin
      void'(cmp(r.mem_write, m.mem_write, "mem_write", ctx));
      void'(cmp(r.mem_addr, m.mem_addr, "mem_addr", ctx));
      void'(cmp(r.mem_be, m.mem_be, "mem_be", ctx));
      be_mask = {{8{m.mem_be[3]}}, {8{m.mem_be[2]}}, {8{m.mem_be[1]}}, {8{m.mem_be[0]}}};
      if (m.mem_write) void'(cmp(r.mem_wdata & be_mask, m.mem_wdata & be_mask, "mem_wdata", ctx));
    end
    if (dut_irq) begin
      // An interrupt is never taken on a multiply/divide in writeback (its finished result
      // would be discarded and the whole operation repeated after MRET): the chapter's rule.
      if (r.insn[6:0] == 7'b0110011 && r.insn[31:25] == 7'b0000001) begin
        idscp_dv_pkg::idscp_report::error(
            name, $sformatf("%s: interrupt taken on the multiply/divide at 0x%08h", prog.name, r.pc
            ));
        prog_mismatches++;
      end
      irq.taken(r.cause[4:0]);
      num_irqs++;
    end else if (r.trap) begin
      num_exceptions++;
    end
    if (model.last_compressed) num_compressed++;
    cls_cycles[model.last_class] += it.cycle - last_cycle;
    cls_count[model.last_class]++;
    last_cycle = it.cycle;
    if (!r.trap && r.pc == prog.perf_begin_pc && perf_begin_cycle == 0) perf_begin_cycle = it.cycle;
    if (!r.trap && r.pc == prog.perf_end_pc && perf_end_cycle == 0) perf_end_cycle = it.cycle;
    foreach (prog.irq_plan[i]) begin
      if (!fired[i] && prog.irq_plan[i].trigger_pc == r.pc && !r.trap) begin
        fired[i] = 1;
        irq.raise_at(prog.irq_plan[i].line, it.cycle + prog.irq_plan[i].delay,
                     prog.irq_plan[i].hold);
      end
    end
    if (!m.trap && m.pc == prog.end_pc) done = 1;
  endfunction

  virtual task run();
    idscp_cc_retire_item it;
    forever begin
      in_mbx.get(it);
      if (!enabled || done) continue;
      check(it);
    end
  endtask

  // Cycles, retired instructions and CPI per instruction class of the current program.
  function void print_stats(longint unsigned end_cycle);
    string s;
    longint unsigned cyc = end_cycle - start_cycle;
    idscp_dv_pkg::idscp_report::info(name, $sformatf(
                                     {
                                       "%s: %0d cycles, %0d retired, CPI %0.2f, %0d",
                                       " compressed, %0d exceptions, %0d interrupts"
                                     },
                                     prog.name,
                                     cyc,
                                     retired,
                                     (retired != 0) ? real'(cyc) / retired : 0.0,
                                     num_compressed,
                                     num_exceptions,
                                     num_irqs
                                     ));
    s = "";
    for (int i = 0; i < NumClasses; i++) begin
      if (cls_count[i] != 0) begin
        s = {
          s,
          $sformatf(
              " %s %0d/%0.2f",
              idscp_ref_hart::class_name(
                  idscp_ref_hart::insn_class_e'(i)
              ),
              cls_count[i],
              real'(cls_cycles[i]) / cls_count[i]
          )
        };
      end
    end
    idscp_dv_pkg::idscp_report::info(name, $sformatf("%s: class count/CPI:%s", prog.name, s));
  endfunction

endclass
