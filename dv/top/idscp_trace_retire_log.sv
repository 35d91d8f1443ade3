// idscp_trace_retire_log: every retire record of both cores (instructions and traps), per hart
// and in order, with the cycle in which it was on the retire interface (cycles counted from the
// core reset release, as the retire monitor counts them). The instruction trace tests compare
// the reconstructed sequence of each hart with these records. run() samples the interface until
// stop() and keeps sampling through resets (a reset restarts the cycle count; clear() empties
// the records).
class idscp_trace_retire_log;

  typedef struct {
    word_t           pc;
    word_t           insn;
    bit              trap;
    word_t           cause;
    word_t           tval;
    int unsigned     priv;
    bit              mem_valid;  // a load or a store (mem_write; an AMO or an SC: a store)
    bit              mem_write;
    word_t           mem_addr;
    longint unsigned cycle;
  } rec_t;

  virtual idscp_tb_retire_if vif;
  rec_t recs[MaxHarts][$];
  longint unsigned cycle = 0;
  protected bit stopped = 1'b0;

  function new(virtual idscp_tb_retire_if vif);
    this.vif = vif;
  endfunction

  function void clear();
    foreach (recs[h]) recs[h].delete();
  endfunction

  function void stop();
    stopped = 1'b1;
  endfunction

  protected function void add(idscp_pkg::retire_t r);
    rec_t e;
    e.pc = r.pc;
    e.insn = r.insn;
    e.trap = r.trap;
    e.cause = r.cause;
    e.tval = r.tval;
    e.priv = r.priv;
    e.mem_valid = r.mem_valid;
    e.mem_write = r.mem_write;
    e.mem_addr = r.mem_addr;
    e.cycle = cycle;
    if (r.hart < MaxHarts) recs[r.hart].push_back(e);
  endfunction

  task run();
    while (!stopped) begin
      @(vif.cb);
      if (!vif.cb.rst_n) begin
        cycle = 0;
        continue;
      end
      cycle++;
      if (vif.cb.cmp.valid === 1'b1) add(vif.cb.cmp);
      if (vif.cb.cc.valid === 1'b1) add(vif.cb.cc);
    end
  endtask

  function string rec2string(rec_t e);
    if (e.trap)
      return $sformatf(
          "cycle %0d trap mepc 0x%08h cause 0x%08h tval 0x%08h priv %0d",
          e.cycle,
          e.pc,
          e.cause,
          e.tval,
          e.priv
      );
    return $sformatf("cycle %0d pc 0x%08h insn 0x%08h priv %0d", e.cycle, e.pc, e.insn, e.priv);
  endfunction

endclass
