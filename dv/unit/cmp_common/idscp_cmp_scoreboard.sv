// idscp_cmp_scoreboard: checks the retire stream of the compute core against one reference hart
// (idscp_ref_hart, RV32IMAC, M mode, mhartid = hart id) per compute hart. Every retire_o record
// of hart h steps model h and is compared field by field: pc, insn, trap and cause; rd_we and,
// for a register write, rd and its value; mem_valid and, for an access, mem_write, mem_addr,
// mem_be and (stores) mem_wdata. Values the model cannot know (cycle, time, mip) are adopted from
// the design. An interrupt record of the design is injected into the model at that boundary (the
// model must take the same interrupt there). AMO, LR and SC outside the DTCM take a store/AMO
// access fault (cause 7) per the load-store unit chapter, which the model does not implement:
// the scoreboard makes the model fault such an access and expects cause 7.
class idscp_cmp_scoreboard extends idscp_dv_pkg::idscp_scoreboard;

  idscp_cfg_pkg::cfg_t cfg;
  idscp_ref_pkg::idscp_ref_mem rmem;
  idscp_ref_pkg::idscp_ref_hart model[];
  int unsigned retired[];  // instructions retired per hart (no traps)
  int unsigned records[];
  int unsigned traps[];
  int unsigned irqs[];
  int unsigned first_cycle[];
  int unsigned last_cycle[];
  logic [31:0] end_pc[];
  bit done[];
  bit check_on[];  // compare this hart's records with its model
  int unsigned cycle = 0;
  bit trace = 1'b0;
  // Trap log for directed checks: "hart:cause:pc".
  string trap_log[$];

  function new(string name, idscp_cfg_pkg::cfg_t cfg, idscp_ref_pkg::idscp_ref_mem rmem);
    int unsigned n;
    super.new(name);
    n = cfg.num_cmp_harts;
    trace = $test$plusargs("cmp_trace");
    this.cfg = cfg;
    this.rmem = rmem;
    model = new[n];
    retired = new[n];
    records = new[n];
    traps = new[n];
    irqs = new[n];
    first_cycle = new[n];
    last_cycle = new[n];
    end_pc = new[n];
    done = new[n];
    check_on = new[n];
    for (int unsigned h = 0; h < n; h++) begin
      model[h] = new($sformatf("ref_hart%0d", h + 1), 1'b0, rmem, h + 1);
      end_pc[h] = 32'hFFFF_FFFF;
      check_on[h] = 1'b1;
    end
  endfunction

  // Restart of hart h (index) at pc: the model takes its reset state.
  function void restart(int unsigned h, logic [31:0] pc);
    model[h].reset(pc);
    done[h] = 1'b0;
  endfunction

  function bit is_dtcm(logic [31:0] a);
    return idscp_pkg::decode_region(a) == idscp_pkg::REGION_DTCM &&
        (a - idscp_pkg::DtcmBase) < cfg.dtcm_bytes;
  endfunction

  // The model's next instruction, when it is an A-extension access outside the DTCM: returns 1
  // and its address, and whether it is LR.
  function bit atomic_outside_dtcm(int unsigned h, output logic [31:0] addr, output bit is_lr);
    logic [31:0] pc = model[h].pc;
    logic [31:0] insn = rmem.read(pc, 4);
    addr  = '0;
    is_lr = 1'b0;
    if (insn[1:0] != 2'b11 || insn[6:0] != 7'b0101111 || insn[14:12] != 3'b010) return 1'b0;
    addr  = model[h].x[insn[19:15]];
    is_lr = (insn[31:27] == 5'b00010);
    if (addr[1:0] != 2'b00) return 1'b0;  // misaligned: the model's own answer stands
    return !is_dtcm(addr);
  endfunction

  function string fmt(idscp_pkg::retire_t r);
    return $sformatf(
        {
          "hart %0d pc 0x%08h insn 0x%08h trap %0d cause 0x%0h rd_we %0d x%0d=0x%08h",
          " mem %0d w %0d a 0x%08h d 0x%08h be %b"
        },
        r.hart,
        r.pc,
        r.insn,
        r.trap,
        r.cause,
        r.rd_we,
        r.rd,
        r.rd_wdata,
        r.mem_valid,
        r.mem_write,
        r.mem_addr,
        r.mem_wdata,
        r.mem_be
    );
  endfunction

  static function logic [31:0] be_mask(logic [3:0] be);
    return {{8{be[3]}}, {8{be[2]}}, {8{be[1]}}, {8{be[0]}}};
  endfunction

  function void check_record(idscp_pkg::retire_t r);
    idscp_pkg::retire_t e;
    int unsigned h;
    string ctx;
    bit is_irq;
    bit fix;
    bit is_lr;
    logic [31:0] fix_addr;
    int unsigned nerr_before = num_mismatches;
    if (r.hart < 1 || r.hart > cfg.num_cmp_harts) begin
      idscp_dv_pkg::idscp_report::error(name, {"retire record of an unknown hart: ", fmt(r)});
      return;
    end
    h = r.hart - 1;
    if (trace) $display("[%0d] RETIRE %s", cycle, fmt(r));
    if (!done[h]) begin
      records[h]++;
      if (first_cycle[h] == 0) first_cycle[h] = cycle;
      last_cycle[h] = cycle;
      if (r.trap) traps[h]++;
      else retired[h]++;
    end
    if (r.trap) trap_log.push_back($sformatf("%0d:%0h:%08h", r.hart, r.cause, r.pc));
    if (!r.trap && r.pc == end_pc[h]) done[h] = 1'b1;
    if (!check_on[h]) return;
    is_irq = r.trap && r.cause[31];
    if (is_irq) begin
      irqs[h]++;
      model[h].mip_lines = 32'h1 << r.cause[4:0];
    end
    fix = !is_irq && atomic_outside_dtcm(h, fix_addr, is_lr);
    if (fix) rmem.add_error(fix_addr, 4, 1'b0, 1'b1, 1'b1);
    e = model[h].step();
    if (fix) begin
      void'(rmem.err_ranges.pop_back());
      e.cause = 32'(idscp_riscv_pkg::EXC_STORE_ACCESS);
      model[h].mcause = e.cause;
    end
    model[h].mip_lines = '0;
    ctx = $sformatf("cycle %0d, design: %s; model: %s", cycle, fmt(r), fmt(e));
    void'(compare(r.pc, e.pc, "pc", ctx));
    void'(compare(r.trap, e.trap, "trap", ctx));
    if (!is_irq) void'(compare(r.insn, e.insn, "insn", ctx));
    if (e.trap) void'(compare(r.cause, e.cause, "cause", ctx));
    if (model[h].last_unpredictable && r.rd_we && e.rd_we && r.rd == e.rd) begin
      model[h].set_reg(r.rd, r.rd_wdata);
      e.rd_wdata = r.rd_wdata;
    end
    void'(compare(r.rd_we, e.rd_we, "rd_we", ctx));
    if (e.rd_we && r.rd_we) begin
      void'(compare(r.rd, e.rd, "rd", ctx));
      void'(compare(r.rd_wdata, e.rd_wdata, "rd value", ctx));
    end
    void'(compare(r.mem_valid, e.mem_valid, "mem_valid", ctx));
    if (e.mem_valid && r.mem_valid) begin
      void'(compare(r.mem_write, e.mem_write, "mem_write", ctx));
      void'(compare(r.mem_addr, e.mem_addr, "mem_addr", ctx));
      void'(compare(r.mem_be, e.mem_be, "mem_be", ctx));
      // Store data: the bytes selected by mem_be (the record's other bytes are not defined).
      if (e.mem_write) begin
        void'(compare(r.mem_wdata & be_mask(e.mem_be), e.mem_wdata & be_mask(e.mem_be), "mem_wdata",
                      ctx));
      end
    end
    if (num_mismatches != nerr_before) begin
      // Resynchronise the model on the design's register result so that one divergence is
      // reported once, not as a cascade.
      if (r.rd_we) model[h].set_reg(r.rd, r.rd_wdata);
    end
  endfunction

  task run();
  endtask

  function void report_ipc();
    for (int unsigned h = 0; h < cfg.num_cmp_harts; h++) begin
      int unsigned cyc = last_cycle[h] - first_cycle[h] + 1;
      if (records[h] == 0) continue;
      idscp_dv_pkg::idscp_report::info(name, $sformatf(
                                       {
                                         "hart %0d: %0d retired, %0d traps (%0d interrupts),",
                                         " %0d cycles, IPC %0.3f"
                                       },
                                       h + 1,
                                       retired[h],
                                       traps[h],
                                       irqs[h],
                                       cyc,
                                       real'(retired[h]) / real'(cyc)
                                       ));
    end
  endfunction

endclass
