// idscp_cc_spike_sb: compares the control core's retire records of one program with the Spike
// commit log of the same image, record by record: pc, instruction, register write (number and
// value), memory access (address, load or store) and store data under the record's byte enables.
// Spike logs no trapping instruction: an exception record of the design consumes no entry, and
// the next record (the handler's first instruction) must be Spike's next entry, so an exception
// that Spike did not take, or one that the design did not take, fails there. Spike takes no
// interrupt: an interrupt record opens a window up to and including the next MRET whose records
// are not compared (the programs' interrupt vectors hold only an MRET, so the interrupted program
// sees nothing but the CSRs of the trap, which it does not read); the record after it is
// compared. A debug halt leaves no record. The comparison ends at the first retirement of the
// program's end address. Every record is kept (cycle and record) for the tests' other checks.
// Errors carry "check spike:".
class idscp_cc_spike_sb;

  typedef logic [31:0] word_t;
  localparam int unsigned MaxErrors = 5;

  string name;
  mailbox #(idscp_cc_retire_item) in_mbx;
  idscp_spike_log log;
  idscp_cc_program prog;
  bit enabled = 0;
  bit done;
  bit diverged;
  bit in_handler;
  bit after_exc;
  int unsigned compared;
  int unsigned irq_skipped;
  int unsigned exceptions;
  int unsigned interrupts;
  int unsigned errors;
  idscp_cc_retire_item records[$];

  function new(string name, mailbox#(idscp_cc_retire_item) in_mbx);
    this.name   = name;
    this.in_mbx = in_mbx;
  endfunction

  function void start(idscp_cc_program prog, idscp_spike_log log);
    idscp_cc_retire_item it;
    while (in_mbx.try_get(it));
    this.prog = prog;
    this.log  = log;
    log.rewind();
    records.delete();
    done = 0;
    diverged = 0;
    in_handler = 0;
    after_exc = 0;
    compared = 0;
    irq_skipped = 0;
    exceptions = 0;
    interrupts = 0;
    errors = 0;
    enabled = 1;
  endfunction

  function void stop();
    enabled = 0;
  endfunction

  protected static function word_t be_mask(logic [3:0] be);
    word_t m = '0;
    for (int i = 0; i < 4; i++) if (be[i]) m[8*i+:8] = 8'hFF;
    return m;
  endfunction

  protected function void fail(string what, idscp_cc_retire_item it, string spike_rec);
    errors++;
    diverged = 1;
    idscp_dv_pkg::idscp_report::error(name, $sformatf(
                                      "check spike: %s record %0d: %s differs; design %s; %s",
                                      prog.name,
                                      records.size() - 1,
                                      what,
                                      it.convert2string(),
                                      spike_rec
                                      ));
  endfunction

  function void step(idscp_cc_retire_item it);
    idscp_pkg::retire_t d = it.rec;
    idscp_spike_log::entry_t s;
    string what = "";
    string srec;
    records.push_back(it);
    if (in_handler) begin
      irq_skipped++;
      if (!d.trap && d.insn == idscp_riscv_pkg::INSN_MRET) in_handler = 0;
      return;
    end
    if (d.trap && d.cause[31]) begin
      interrupts++;
      irq_skipped++;
      in_handler = 1;
      return;
    end
    if (d.trap) begin
      exceptions++;
      after_exc = 1;
      return;
    end
    if (log.at_end()) begin
      fail("the Spike log ended before", it, "no Spike entry");
      return;
    end
    s = log.entries[log.next];
    log.next++;
    srec = $sformatf(
        "Spike line %0d pc 0x%08h insn 0x%08h x%0d=0x%08h (we %0d) mem %0d%0d 0x%08h data 0x%08h",
        s.line,
        s.pc,
        s.insn,
        s.rd,
        s.rd_value,
        s.rd_we,
        s.mem_valid,
        s.mem_write,
        s.mem_addr,
        s.mem_data
    );
    if (d.pc !== s.pc) what = after_exc ? "pc after an exception of the design" : "pc";
    else if (d.insn[15:0] !== s.insn[15:0] || (d.insn[1:0] == 2'b11 && d.insn !== s.insn))
      what = "instruction";
    else if (s.rd_we && s.rd != 0 && !(d.rd_we && d.rd == s.rd && d.rd_wdata == s.rd_value))
      what = "register write";
    else if (d.rd_we && d.rd != 0 && !(s.rd_we && s.rd == d.rd)) what = "register write";
    else if (d.mem_valid !== s.mem_valid ||
             (s.mem_valid && (d.mem_addr !== s.mem_addr || d.mem_write !== s.mem_write)))
      what = "memory access";
    else if (s.mem_write && (d.mem_wdata & be_mask(d.mem_be)) !== (s.mem_data & be_mask(d.mem_be)))
      what = "store data";
    after_exc = 0;
    compared++;
    if (what != "") begin
      fail(what, it, srec);
      return;
    end
    if (d.pc == prog.end_pc) done = 1;
  endfunction

  virtual task run();
    idscp_cc_retire_item it;
    forever begin
      in_mbx.get(it);
      if (!enabled || done || diverged) continue;
      step(it);
    end
  endtask

endclass
