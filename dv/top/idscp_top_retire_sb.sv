// idscp_top_retire_sb: per-hart retire-stream scoreboard of the top-level tests.
// Each retire record of hart h steps hart h's instruction-set model (all harts share one model
// memory holding the loaded images) and is compared field by field: PC, instruction, trap and
// cause, destination register and value, memory address, byte enables and store data. When a
// Spike commit log is attached to hart h the record is also compared with the log's next entry.
// Values the model cannot know are adopted from the design and counted: counter and mip CSR
// reads (the model flags them), loads from register segments and the fast page (not modelled
// here; the programs check those values themselves), and loads of mailbox words that another
// hart writes (the design may return an earlier value of the word; it must be a value the word
// held). After the first mismatch of a hart its later records are counted but not compared.
// An interrupt record of the design (trap with mcause bit 31) is injected into hart h's model
// at that boundary (its line alone, for that step): the model must take the same interrupt,
// which it does only when the interrupt is enabled in its mie and mstatus.MIE.
// Spike takes no interrupt and logs no trapping instruction. An exception record consumes no
// Spike entry: Spike took the same exception, and the next record (the handler's first
// instruction) is compared with Spike's next entry, so an exception that Spike did not take
// fails there. An interrupt record starts a handler window: the hart's records up to and
// including its next MRET are compared with the model only, and the record after the MRET (the
// interrupted instruction) is compared with Spike's next entry (the handler restores every
// register and CSR that the program reads). With spike_sc_sync (programs that follow every SC
// with a store of its data and a constant into its destination), an SC whose outcome differs
// from Spike's because Spike dropped the reservation at its scheduling quantum, or because the
// design took an interrupt or rolled the hart back after the hart's last LR, is counted and the
// comparison goes on. Rollbacks of the recovery unit (Cfg.recovery) are followed through an undo
// journal of each compute hart (rcv_record(), idscp_top_rcv_journal).
// Counter values are masked in the comparison with Spike (idscp_top_counter_mask): the value of
// a counter CSR read, and every value computed from it, is not compared with Spike's.
// Also records the end-of-program events (tohost, control-core verdict, markers). A program
// built for several harts ends each hart with a store to its exit word, which counts as its
// tohost; the hart's Spike comparison ends with that record (hart 1 then waits for the others,
// a loop whose length depends on the harts' interleaving).
class idscp_top_retire_sb extends idscp_scoreboard;

  idscp_ref_mem mem;
  idscp_ref_hart model[MaxHarts];
  idscp_spike_log spike[MaxHarts];
  idscp_top_cov cov;
  idscp_top_counter_mask cmask;

  int unsigned retired[MaxHarts];
  int unsigned traps[MaxHarts];
  int unsigned adopted[MaxHarts];
  int unsigned spike_checked[MaxHarts];
  bit diverged[MaxHarts];
  bit spike_diverged[MaxHarts];
  bit spike_done[MaxHarts];  // Spike compared up to the hart's exit store
  bit spike_ended[MaxHarts];  // Spike left the program's path (SC across its quantum)
  bit spike_in_handler[MaxHarts];  // in an interrupt handler: records not compared with Spike
  bit irq_since_lr[MaxHarts];  // an interrupt or a rollback after the hart's last LR
  bit spike_after_exc[MaxHarts];  // the previous record was an exception
  int unsigned irqs[MaxHarts];
  int unsigned spike_skipped[MaxHarts];  // records of interrupt handlers (model only)
  int unsigned spike_exc[MaxHarts];  // exception records resynchronized with Spike
  int unsigned spike_sc_resync[MaxHarts];  // SCs whose outcome differs from Spike's, tolerated
  bit spike_sc_sync = 1'b0;  // the programs converge after every SC (see above)
  idscp_pkg::retire_t last_rec[MaxHarts];
  longint unsigned first_cycle[MaxHarts];
  longint unsigned last_cycle[MaxHarts];

  // End-of-program events.
  bit tohost_seen[MaxHarts];
  word_t tohost_value[MaxHarts];
  bit cc_status_seen;
  word_t cc_status_value;
  bit exit_seen[MaxHarts];
  // Bytes loaded by the hart's retired loads and the cycle of its last retired load.
  longint unsigned load_bytes[MaxHarts];
  longint unsigned last_load_cycle[MaxHarts];
  // Markers: per hart, the cycle and the hart's retired count at each marker value; the sum of
  // the retired counts of all compute harts, the hart's load bytes and last load cycle there.
  longint unsigned mark_cycle[MaxHarts][int];
  int unsigned mark_retired[MaxHarts][int];
  longint unsigned mark_total[MaxHarts][int];
  longint unsigned mark_load_bytes[MaxHarts][int];
  longint unsigned mark_load_cycle[MaxHarts][int];

  // Values each mailbox word has held (cross-hart communication).
  word_t mbox_hist[word_t][$];
  // Bytes of external memory written by retired stores (for the AXI checks).
  bit ext_store_bytes[word_t];
  // The control core's external data accesses, in program order: those of its model's steps
  // (idscp_ref_hart, last_ext_*; an access answered with an error included), for the AXI
  // scoreboard, which pairs them with the manager's transactions of the control core's data
  // source and takes each paired one off this list.
  typedef struct {
    word_t addr;
    bit write;
    int unsigned bytes;
    bit priv_m;  // effective data privilege M
    longint unsigned cycle;  // retire cycle of the instruction
  } cc_ext_acc_t;
  cc_ext_acc_t cc_ext_acc[$];
  // Words outside the mailbox page that several harts share: their loads are compared with the
  // values the word has held, like the mailbox words (add_shared_word()).
  bit shared_words[word_t];

  // Recovery (Cfg.recovery, rcv_on): per compute hart, the undo journal of its model and the
  // rollbacks and discarded records seen (see rollback()).
  localparam word_t RcvCauseMin = 32'd1;
  localparam word_t RcvCauseMax = 32'd4;
  typedef struct {
    longint unsigned cycle;
    word_t pc;
    word_t cause;
    word_t undone;
    int unsigned record;  // the hart's retired records before it
    int unsigned reg_writes;  // register writes among the undone records
    int unsigned stores;  // stores among the undone records
  } rcv_rollback_t;
  bit rcv_on = 1'b0;
  int unsigned rcv_log_entries = 0;  // L of the configuration
  idscp_top_rcv_journal journal[MaxHarts];
  int unsigned rollbacks[MaxHarts];
  int unsigned discarded[MaxHarts];  // records undone by rollbacks
  rcv_rollback_t rb_log[MaxHarts][$];  // every rollback record of the run

  // Redundant-thread pairs (Cfg.rtm): a trailing hart t with twin_of[t] = l is not compared
  // with a model: each of its records must equal the leading hart l's record of the same number
  // (the leading hart's records wait in twin_q[l]). A rollback record of the leading hart drops
  // its waiting records (the pair re-executes them from the common checkpoint). Set by the test
  // (twin_of survives clear()).
  int unsigned twin_of[MaxHarts];
  bit twin_lead[MaxHarts];
  idscp_pkg::retire_t twin_q[MaxHarts][$];
  int unsigned twin_checks[MaxHarts];
  int unsigned twin_errors[MaxHarts];
  int unsigned twin_rollbacks[MaxHarts];

  function new(string name, idscp_ref_mem mem, idscp_top_cov cov);
    super.new(name);
    this.mem = mem;
    this.cov = cov;
    cmask = new();
    rcv_on = mem.cfg.recovery;
    rcv_log_entries = mem.cfg.rcv_log_entries;
    clear();
  endfunction

  function void clear();
    foreach (model[h]) begin
      model[h] = null;
      spike[h] = null;
      retired[h] = 0;
      traps[h] = 0;
      adopted[h] = 0;
      spike_checked[h] = 0;
      diverged[h] = 1'b0;
      spike_diverged[h] = 1'b0;
      spike_done[h] = 1'b0;
      spike_ended[h] = 1'b0;
      spike_in_handler[h] = 1'b0;
      irq_since_lr[h] = 1'b0;
      spike_after_exc[h] = 1'b0;
      irqs[h] = 0;
      spike_skipped[h] = 0;
      spike_exc[h] = 0;
      spike_sc_resync[h] = 0;
      tohost_seen[h] = 1'b0;
      exit_seen[h] = 1'b0;
      load_bytes[h] = 0;
      last_load_cycle[h] = 0;
      tohost_value[h] = '0;
      first_cycle[h] = 0;
      last_cycle[h] = 0;
      mark_cycle[h].delete();
      mark_retired[h].delete();
      mark_total[h].delete();
      mark_load_bytes[h].delete();
      mark_load_cycle[h].delete();
    end
    cc_status_seen  = 1'b0;
    cc_status_value = '0;
    cmask.clear();
    mbox_hist.delete();
    ext_store_bytes.delete();
    cc_ext_acc.delete();
    shared_words.delete();
    foreach (journal[h]) begin
      if (journal[h] == null) journal[h] = new();
      journal[h].clear();
      rollbacks[h] = 0;
      discarded[h] = 0;
      rb_log[h].delete();
      twin_q[h].delete();
      twin_checks[h] = 0;
      twin_errors[h] = 0;
      twin_rollbacks[h] = 0;
    end
  endfunction

  // Makes hart t the trailing hart of hart l (see twin_of).
  function void set_twin(int unsigned t, int unsigned l);
    twin_of[t]   = l;
    twin_lead[l] = 1'b1;
  endfunction

  protected function bit twin_equal(idscp_pkg::retire_t l, idscp_pkg::retire_t t);
    word_t m = be_mask(l.mem_be);
    if (l.pc !== t.pc || l.insn !== t.insn || l.trap !== t.trap) return 1'b0;
    if (l.trap) return l.cause === t.cause && l.tval === t.tval;
    if (l.rd_we !== t.rd_we || (l.rd_we && (l.rd !== t.rd || l.rd_wdata !== t.rd_wdata)))
      return 1'b0;
    if (l.mem_valid !== t.mem_valid) return 1'b0;
    if (l.mem_valid && (l.mem_write !== t.mem_write || l.mem_addr !== t.mem_addr ||
                        l.mem_be !== t.mem_be))
      return 1'b0;
    if (l.mem_valid && l.mem_write && ((l.mem_wdata & m) !== (t.mem_wdata & m))) return 1'b0;
    return 1'b1;
  endfunction

  // A record of a trailing hart: compared with its leading hart's record of the same number.
  protected function void twin_check(int unsigned h, idscp_top_retire_item it);
    int unsigned l = twin_of[h];
    idscp_pkg::retire_t d = it.r;
    if (d.rollback) begin
      twin_rollbacks[h]++;
      return;
    end
    retired[h]++;
    if (twin_q[l].size() == 0) begin
      twin_errors[h]++;
      num_mismatches++;
      idscp_report::error(name, {
                          "trailing-hart record before its leading hart's: ", it.convert2string()});
      return;
    end
    twin_checks[h]++;
    num_checks++;
    if (!twin_equal(twin_q[l][0], d)) begin
      twin_errors[h]++;
      num_mismatches++;
      if (twin_errors[h] <= 10)
        idscp_report::error(name, $sformatf(
                            "hart %0d record %0d differs from hart %0d: %s (pc 0x%08h insn 0x%08h)",
                            h,
                            retired[h],
                            l,
                            it.convert2string(),
                            twin_q[l][0].pc,
                            twin_q[l][0].insn
                            ));
    end
    void'(twin_q[l].pop_front());
  endfunction

  // A word that several harts share (after init_mailbox): its history starts with its value in
  // the model memory now.
  function void add_shared_word(word_t a);
    word_t wa = {a[31:2], 2'b00};
    shared_words[wa] = 1'b1;
    mbox_hist[wa].push_back(mem.read(wa, 4));
  endfunction

  // A value that the testbench itself wrote into a mailbox or shared word (model memory too).
  function void note_bench_write(word_t a, word_t v);
    word_t wa = {a[31:2], 2'b00};
    mem.write(wa, v, 4);
    mbox_hist[wa].push_back(v);
  endfunction

  // Starts the model of hart h at pc (registers zero, CSRs at reset).
  function void start_hart(int unsigned h, word_t pc, idscp_spike_log log = null);
    model[h] = new($sformatf("hart%0d", h), h == 0, mem, h);
    model[h].reset(pc);
    spike[h] = log;
    if (log != null) log.rewind();
    cmask.start_hart(h, (log != null) ? log.boot_records : 0);
  endfunction

  // Snapshot of the mailbox page after the images are loaded.
  function void init_mailbox();
    mbox_hist.delete();
    for (word_t a = MboxBase; a < MboxBase + MboxBytes; a += 4)
    mbox_hist[a].push_back(mem.read(a, 4));
  endfunction

  protected function bit in_mbox(word_t a);
    return (a >= MboxBase && a < MboxBase + MboxBytes) || shared_words.exists({a[31:2], 2'b00});
  endfunction

  protected function bit adoptable_region(word_t a);
    idscp_pkg::region_e r = idscp_pkg::decode_region(a);
    return r == idscp_pkg::REGION_SHARED || r == idscp_pkg::REGION_PRIVATE ||
        r == idscp_pkg::REGION_AXIS || r == idscp_pkg::REGION_FAST_PAGE;
  endfunction

  protected function bit in_hist(word_t a, word_t v, word_t mask, int unsigned shift);
    word_t wa = {a[31:2], 2'b00};
    if (!mbox_hist.exists(wa)) return 1'b0;
    foreach (mbox_hist[wa][i])
    if ((((mbox_hist[wa][i] >> shift) & mask)) == (v & mask)) return 1'b1;
    return 1'b0;
  endfunction

  protected function void mismatch(int unsigned h, string what, idscp_top_retire_item it,
                                   idscp_pkg::retire_t e);
    idscp_top_retire_item m = new(e, it.cycle);
    num_mismatches++;
    diverged[h] = 1'b1;
    idscp_report::error(name, $sformatf(
                        "hart %0d record %0d (cycle %0d): %s", h, retired[h], it.cycle, what));
    $display("    design: %s", it.convert2string());
    $display("    model:  %s", m.convert2string());
  endfunction

  protected static function word_t be_mask(logic [3:0] be);
    word_t m = '0;
    for (int i = 0; i < 4; i++) if (be[i]) m[8*i+:8] = 8'hFF;
    return m;
  endfunction

  // ------------------------------------------------------------------------------ recovery
  protected function idscp_top_rcv_journal::spike_pos_t spike_pos(int unsigned h);
    idscp_top_rcv_journal::spike_pos_t p;
    p.next = (spike[h] != null) ? spike[h].next : 0;
    p.in_handler = spike_in_handler[h];
    p.after_exc = spike_after_exc[h];
    p.irq_since_lr = irq_since_lr[h];
    return p;
  endfunction

  // Rollback of hart h to the state before its record n: the model, the model memory (the
  // interval's stores undone) and the position in the Spike log; the records from n on are
  // discarded. Fails the hart when n is no longer in the journal.
  function void rollback(int unsigned h, int unsigned n, longint unsigned cycle);
    idscp_top_rcv_journal::spike_pos_t p;
    int unsigned undone;
    if (model[h] == null || diverged[h]) return;
    if (!journal[h].restore(n, model[h], mem, p, undone)) begin
      num_mismatches++;
      diverged[h] = 1'b1;
      idscp_report::error(name, $sformatf(
                          "hart %0d (cycle %0d): rollback to record %0d, which the journal %s",
                          h,
                          cycle,
                          n,
                          "no longer holds"
                          ));
      return;
    end
    rollbacks[h]++;
    discarded[h] += undone;
    if (spike[h] != null) begin
      spike[h].next = p.next;
      spike_in_handler[h] = p.in_handler;
      spike_after_exc[h] = p.after_exc;
      irq_since_lr[h] = p.irq_since_lr;
    end
  endfunction

  // A checkpoint of hart h committed with its record n as the first of the next interval: no
  // rollback can return before n.
  function void commit(int unsigned h, int unsigned n);
    if (journal[h] != null) journal[h].drop_before(n);
  endfunction

  // Rollback record (recovery unit chapter, Retire records): trap = 1, rollback = 1, pc = the
  // checkpoint PC, cause = the trigger code (1 to 4), tval = D, the number of the hart's records
  // since the newest commit point, which the rollback undoes; no instruction, register write or
  // memory access. The last D records of the hart are dropped: the model, the model memory and
  // the Spike position return to the state before the first of them, which must be at pc; the
  // rollback clears the hart's reservation. The record is not counted as retired. Returns 1 for a
  // rollback record.
  protected function bit rcv_record(int unsigned h, idscp_top_retire_item it);
    idscp_pkg::retire_t d = it.r;
    rcv_rollback_t rb;
    int unsigned depth;
    if (d.rollback !== 1'b1) return 1'b0;
    rb.cycle = it.cycle;
    rb.pc = d.pc;
    rb.cause = d.cause;
    rb.undone = d.tval;
    rb.record = retired[h];
    rb.reg_writes = 0;
    rb.stores = 0;
    if (d.cause < RcvCauseMin || d.cause > RcvCauseMax || d.trap !== 1'b1 || d.insn !== '0 ||
        d.rd_we !== 1'b0 || d.mem_valid !== 1'b0) begin
      rb_log[h].push_back(rb);
      rcv_fail(h, it, "rollback record fields (trap 1, trigger code 1 to 4, no instruction)");
      return 1'b1;
    end
    depth = journal[h].entries.size();
    if (d.tval > depth) begin
      rb_log[h].push_back(rb);
      rcv_fail(h, it, $sformatf("rollback undoes %0d records, the journal holds %0d", d.tval, depth
               ));
      return 1'b1;
    end
    journal[h].count_newest(d.tval, rb.reg_writes, rb.stores);
    rb_log[h].push_back(rb);
    // The open interval never holds more than L - 4 register writes or S - 4 stores (S = L / 2
    // held-store entries): a commit point is declared when at most five log or held-store entries
    // are free.
    num_checks++;
    if (rb.reg_writes > rcv_log_entries - 4 || rb.stores > rcv_log_entries / 2 - 4) begin
      num_mismatches++;
      idscp_report::error(name, $sformatf(
                          "hart %0d (cycle %0d): rollback undoes %0d register writes and %0d %s",
                          h,
                          it.cycle,
                          rb.reg_writes,
                          rb.stores,
                          $sformatf(
                              "stores (at most %0d and %0d)",
                              rcv_log_entries - 4,
                              rcv_log_entries / 2 - 4
                          )
                          ));
    end
    if (d.tval != 0) rollback(h, journal[h].entries[depth-d.tval].index, it.cycle);
    else rollbacks[h]++;
    if (diverged[h]) return 1'b1;
    // The rollback clears the reservation, as an interrupt does: an SC after it may fail where
    // Spike's succeeds (spike_sc_sync). After the hart's last store of its program (tohost or
    // its exit word) a rollback can wake it in its final sleep loop, past the end of Spike's
    // log: the Spike comparison of the hart ends there (the model goes on).
    model[h].resv_valid = 1'b0;
    irq_since_lr[h] = 1'b1;
    if (tohost_seen[h] || exit_seen[h]) spike_done[h] = 1'b1;
    num_checks++;
    if (model[h].pc !== d.pc)
      rcv_fail(h, it, $sformatf("rollback PC, the model resumes at 0x%08h", model[h].pc));
    return 1'b1;
  endfunction

  protected function void rcv_fail(int unsigned h, idscp_top_retire_item it, string what);
    num_mismatches++;
    diverged[h] = 1'b1;
    idscp_report::error(name, $sformatf(
                        "hart %0d record %0d (cycle %0d): %s: %s",
                        h,
                        retired[h],
                        it.cycle,
                        what,
                        it.convert2string()
                        ));
  endfunction

  // Compares one design record with the model. Virtual: the environment calls it through its
  // base handle, and the tests' scoreboards extend it.
  virtual function void check(idscp_top_retire_item it);
    idscp_pkg::retire_t d = it.r;
    idscp_pkg::retire_t e;
    int unsigned h = d.hart;
    bit insn_ok;
    if (twin_of[h] != 0) begin
      twin_check(h, it);
      return;
    end
    if (twin_lead[h]) begin
      if (d.rollback) twin_q[h].delete();
      else twin_q[h].push_back(d);
    end
    if (model[h] == null) begin
      num_mismatches++;
      idscp_report::error(name, {
                          "retire record of a hart the test did not start: ", it.convert2string()});
      return;
    end
    if (rcv_on && h != 0 && !diverged[h]) begin
      if (rcv_record(h, it)) return;
      journal[h].push(retired[h], model[h], mem, spike_pos(h), !d.trap && d.rd_we && d.rd != 0,
                      !d.trap && d.mem_valid && d.mem_write, d.mem_addr, d.mem_be);
    end
    if (retired[h] == 0) first_cycle[h] = it.cycle;
    last_cycle[h] = it.cycle;
    last_rec[h]   = d;
    retired[h]++;
    if (d.trap) traps[h]++;
    if (d.trap && d.cause[31]) irqs[h]++;
    if (!d.trap && d.mem_valid && !d.mem_write) begin
      load_bytes[h] += $countones(d.mem_be);
      last_load_cycle[h] = it.cycle;
    end
    note_events(h, it);
    note_window_write(d);
    if (spike[h] != null && !spike_diverged[h] && !spike_done[h] && !spike_ended[h]) begin
      spike_step(h, it);
      spike_done[h] = exit_seen[h];
    end
    if (diverged[h]) return;
    if (d.trap && d.cause[31]) begin
      // The design's interrupt, offered to the model at this boundary only.
      model[h].mip_lines = word_t'(1) << d.cause[4:0];
      e = model[h].step();
      model[h].mip_lines = '0;
    end else begin
      e = model[h].step();
    end
    if (h == 0 && model[h].last_ext_valid) begin
      cc_ext_acc.push_back('{model[h].last_ext_addr, model[h].last_ext_write,
                           model[h].last_ext_bytes, model[h].last_ext_priv_m, it.cycle});
    end
    if (cov != null) cov.sample_retire(h, int'(model[h].last_class));
    num_checks++;
    // An interrupt record of the model carries no instruction (none was fetched).
    insn_ok = (d.insn[15:0] == e.insn[15:0]) && (e.insn[1:0] != 2'b11 || d.insn == e.insn);
    if (e.trap && e.cause[31]) insn_ok = 1'b1;
    if (d.pc !== e.pc || !insn_ok) begin
      mismatch(h, "PC or instruction", it, e);
      return;
    end
    if (d.trap !== e.trap || (e.trap && d.cause !== e.cause)) begin
      mismatch(h, "trap or cause", it, e);
      return;
    end
    if (e.trap) begin
      if (cov != null) cov.sample_trap(h, e.cause);
      return;
    end
    if (d.mem_valid !== e.mem_valid || (e.mem_valid && (d.mem_write !== e.mem_write ||
        d.mem_addr !== e.mem_addr || d.mem_be !== e.mem_be ||
        (e.mem_write && (d.mem_wdata & be_mask(
            e.mem_be
        )) !== (e.mem_wdata & be_mask(
            e.mem_be
        )))))) begin
      mismatch(h, "memory access", it, e);
      return;
    end
    if (e.mem_valid && e.mem_write) note_store(e);
    if (d.rd_we !== e.rd_we || (e.rd_we && d.rd !== e.rd)) begin
      mismatch(h, "destination register", it, e);
      return;
    end
    if (e.rd_we && d.rd_wdata !== e.rd_wdata) begin
      if (may_adopt(h, d, e)) begin
        model[h].set_reg(e.rd, d.rd_wdata);
        adopted[h]++;
      end else begin
        mismatch(h, "destination value", it, e);
      end
    end
  endfunction

  protected function bit may_adopt(int unsigned h, idscp_pkg::retire_t d, idscp_pkg::retire_t e);
    if (model[h].last_unpredictable) return 1'b1;
    if (!e.mem_valid || e.mem_write) return 1'b0;
    if (adoptable_region(e.mem_addr)) return 1'b1;
    if (in_mbox(e.mem_addr)) begin
      // Load data is extended from the accessed bytes: compare those bytes.
      int unsigned shift = 8 * e.mem_addr[1:0];
      return in_hist(e.mem_addr, d.rd_wdata, be_mask(e.mem_be), shift);
    end
    return 1'b0;
  endfunction

  protected function void note_store(idscp_pkg::retire_t e);
    word_t wa = {e.mem_addr[31:2], 2'b00};
    if (in_mbox(e.mem_addr)) mbox_hist[wa].push_back(mem.read(wa, 4));
    if (idscp_pkg::decode_region(e.mem_addr) == idscp_pkg::REGION_EXTERNAL) begin
      for (int i = 0; i < 4; i++) if (e.mem_be[i]) ext_store_bytes[e.mem_addr+i] = 1'b1;
    end
  endfunction

  protected function void note_events(int unsigned h, idscp_top_retire_item it);
    idscp_pkg::retire_t d = it.r;
    if (d.trap || !d.mem_valid || !d.mem_write || d.mem_be != 4'hF) return;
    if (h != 0 && d.mem_addr == ToHost && !tohost_seen[h]) begin
      tohost_seen[h]  = 1'b1;
      tohost_value[h] = d.mem_wdata;
    end
    if (h == 0 && d.mem_addr == CcStatus && !cc_status_seen) begin
      cc_status_seen  = 1'b1;
      cc_status_value = d.mem_wdata;
    end
    if (h != 0 && d.mem_addr == ExitBase + 4 * h && !exit_seen[h]) begin
      exit_seen[h] = 1'b1;
      if (!tohost_seen[h]) begin
        tohost_seen[h]  = 1'b1;
        tohost_value[h] = d.mem_wdata;
      end
    end
    if (h != 0 && d.mem_addr == MarkBase + 4 * h) begin
      longint unsigned total = 0;
      for (int unsigned k = 1; k < MaxHarts; k++) total += retired[k];
      mark_cycle[h][int'(d.mem_wdata)] = it.cycle;
      mark_retired[h][int'(d.mem_wdata)] = retired[h];
      mark_total[h][int'(d.mem_wdata)] = total;
      mark_load_bytes[h][int'(d.mem_wdata)] = load_bytes[h];
      mark_load_cycle[h][int'(d.mem_wdata)] = last_load_cycle[h];
    end
  endfunction

  // A control-core store into the performance-monitor window of compute hart k changes k's
  // registers at a time that k's instruction stream does not fix: k's model stops predicting
  // them (idscp_ref_hpm::external_write).
  protected function void note_window_write(idscp_pkg::retire_t d);
    word_t win = idscp_regmap_pkg::CmpregBase + word_t'(idscp_regmap_pkg::CMPREG_HPM);
    int unsigned k;
    if (d.hart != 0 || d.trap || !d.mem_valid || !d.mem_write) return;
    if (d.mem_addr < win || d.mem_addr >= idscp_regmap_pkg::CmpregBase + 32'h1000) return;
    k = (d.mem_addr - win) / idscp_regmap_pkg::CmpregHpmStride + 1;
    if (k < MaxHarts && model[k] != null && model[k].hpm != null) model[k].hpm.external_write();
  endfunction

  protected static function bit is_lr(word_t insn);
    return insn[6:0] == 7'h2F && insn[31:27] == 5'b00010;
  endfunction

  protected static function bit is_sc(word_t insn);
    return insn[6:0] == 7'h2F && insn[31:27] == 5'b00011;
  endfunction

  // Spike comparison of one design record: exceptions and interrupt handler windows as described
  // at the top, every other record against the log's next entry.
  protected function void spike_step(int unsigned h, idscp_top_retire_item it);
    idscp_pkg::retire_t d = it.r;
    word_t rd_bits;
    word_t rd_offset;
    bit data_masked;
    if (spike_in_handler[h]) begin
      spike_skipped[h]++;
      if (!d.trap) counter_flow(h, d, rd_bits, rd_offset, data_masked);
      if (!d.trap && d.insn == idscp_riscv_pkg::INSN_MRET) spike_in_handler[h] = 1'b0;
      return;
    end
    if (d.trap && d.cause[31]) begin
      spike_in_handler[h] = 1'b1;
      irq_since_lr[h] = 1'b1;
      spike_skipped[h]++;
      return;
    end
    if (d.trap) begin
      spike_exc[h]++;
      spike_after_exc[h] = 1'b1;
      return;
    end
    check_spike(h, it);
    spike_after_exc[h] = 1'b0;
    if (is_lr(d.insn)) irq_since_lr[h] = 1'b0;
  endfunction

  // Counter masks of record d of hart h (idscp_top_counter_mask), updated with the record; also
  // for the records that are not compared with Spike (an interrupt handler's), so that the
  // registers and memory they leave are masked as their values are.
  protected function void counter_flow(int unsigned h, idscp_pkg::retire_t d, output word_t rd_bits,
                                       output word_t rd_offset, output bit data_masked);
    word_t insn32 = d.insn;
    bit ir_set = model[h].hpm != null && model[h].hpm.ir_set();
    if (d.insn[1:0] != 2'b11) begin
      bit ill;
      insn32 = model[h].expand_c(d.insn[15:0], ill);
    end
    cmask.step(h, insn32, d, ir_set, rd_bits, rd_offset, data_masked);
  endfunction

  // Compares one design record with the next entry of hart h's Spike commit log.
  protected function void check_spike(int unsigned h, idscp_top_retire_item it);
    idscp_pkg::retire_t d = it.r;
    idscp_spike_log::entry_t s;
    string what = "";
    bit have_entry = 1'b0;
    bit sc_spike_only;
    word_t rd_bits;
    word_t rd_offset;
    bit data_masked;
    counter_flow(h, d, rd_bits, rd_offset, data_masked);
    if (spike[h].at_end()) begin
      what = "the design retired more instructions than the Spike log holds";
    end else begin
      s = spike[h].entries[spike[h].next];
      spike[h].next++;
      have_entry = 1'b1;
      if (d.pc !== s.pc && spike_after_exc[h])
        what = "PC (after an exception of the design, which Spike may not have taken)";
      else if (d.pc !== s.pc) what = "PC";
      else if (d.insn[15:0] !== s.insn[15:0] || (d.insn[1:0] == 2'b11 && d.insn !== s.insn))
        what = "instruction";
      else if (s.rd_we && s.rd != 0 &&
               !(d.rd_we && d.rd == s.rd &&
                 (((d.rd_wdata + rd_offset) ^ s.rd_value) & rd_bits) == 0))
        what = "register write";
      else if (d.rd_we && d.rd != 0 && !(s.rd_we && s.rd == d.rd)) what = "register write";
      else if (d.mem_valid !== s.mem_valid || (s.mem_valid && (d.mem_addr !== s.mem_addr ||
               d.mem_write !== s.mem_write)))
        what = "memory access";
      else if (s.mem_write && !data_masked && (d.mem_wdata & be_mask(
              d.mem_be
          )) !== (s.mem_data & be_mask(
              d.mem_be
          )))
        what = "store data";
    end
    spike_checked[h]++;
    sc_spike_only = have_entry && idscp_spike_log::sc_across_quantum(s);
    if (what != "" && spike_sc_sync && have_entry && !d.trap && is_sc(
            d.insn
        ) && d.pc == s.pc && d.insn == s.insn && d.rd_we && s.rd_we && d.rd == s.rd &&
            ((sc_spike_only && d.rd_wdata == 0) ||
             (irq_since_lr[h] && d.rd_wdata == 1 && s.rd_value == 0))) begin
      // The program's next two instructions make the states equal again (spike_sc_sync).
      string why = "an interrupt or a rollback after the LR";
      if (sc_spike_only) why = "the LR in an earlier Spike quantum";
      spike_sc_resync[h]++;
      idscp_report::info("spike", $sformatf(
                         "hart %0d record %0d: SC result %0d in the design, %0d in Spike (%s); %s",
                         h,
                         retired[h],
                         d.rd_wdata,
                         s.rd_value,
                         why,
                         "compared on"
                         ));
      return;
    end
    if (what != "" && !d.trap && d.rd_we && d.rd_wdata == 0 && sc_spike_only) begin
      // Spike dropped the reservation at its quantum boundary: its run no longer follows the
      // program's architectural path. The reference model keeps checking every record.
      spike_ended[h] = 1'b1;
      idscp_report::info("spike", $sformatf(
                         "hart %0d record %0d: SC failed in Spike only (%s %0d-step quantum); %s",
                         h,
                         retired[h],
                         "LR in an earlier",
                         idscp_spike_log::InterleaveSteps,
                         "the comparison with Spike ends here"
                         ));
      return;
    end
    if (what != "") begin
      spike_diverged[h] = 1'b1;
      num_mismatches++;
      if (!have_entry) begin
        idscp_report::error("spike", $sformatf(
                            "hart %0d record %0d: %s: %s", h, retired[h], what, it.convert2string()
                            ));
      end else begin
        idscp_report::error("spike", $sformatf(
                            "hart %0d record %0d differs from %s line %0d (%s)",
                            h,
                            retired[h],
                            spike[h].path,
                            s.line,
                            what
                            ));
        $display("    design: %s", it.convert2string());
        $display("    spike:  pc 0x%08h insn 0x%08h x%0d (%0d) = 0x%08h mem %0d/%0d 0x%08h 0x%08h",
                 s.pc, s.insn, s.rd, s.rd_we, s.rd_value, s.mem_valid, s.mem_write, s.mem_addr,
                 s.mem_data);
      end
    end
  endfunction

  virtual task run();
  endtask

  // End of test: every started hart retired something; a Spike log was consumed up to the
  // design's final sleep loop (at most 8 bytes past the last retired PC), or up to the hart's
  // exit store.
  virtual function void final_check();
    foreach (model[h]) begin
      if (model[h] == null) continue;
      if (retired[h] == 0) idscp_report::error(name, $sformatf("hart %0d retired nothing", h));
      if (spike[h] != null && !spike_diverged[h] && !spike_done[h] && !spike_ended[h]) begin
        while (!spike[h].at_end()) begin
          idscp_spike_log::entry_t s = spike[h].entries[spike[h].next];
          if (s.pc < last_rec[h].pc || s.pc > last_rec[h].pc + 8) begin
            idscp_report::error("spike", $sformatf(
                                {
                                  "hart %0d stopped after %0d records; ",
                                  "Spike continues at line %0d (pc 0x%08h)"
                                },
                                h,
                                retired[h],
                                s.line,
                                s.pc
                                ));
            break;
          end
          spike[h].next++;
        end
      end
    end
  endfunction

  virtual function void report();
    foreach (model[h]) begin
      if (model[h] == null) continue;
      idscp_report::info(name, $sformatf(
                         {
                           "hart %0d: %0d records (%0d traps, %0d interrupts), %0d compared with ",
                           "the model, %0d with Spike (%0d exceptions resynchronized, %0d ",
                           "interrupt-handler records model only, %0d SC outcomes tolerated), ",
                           "%0d values adopted, %0d counter reads masked and %0d instret reads ",
                           "compared with Spike (%0d values masked)"
                         },
                         h,
                         retired[h],
                         traps[h],
                         irqs[h],
                         retired[h],
                         spike_checked[h],
                         spike_exc[h],
                         spike_skipped[h],
                         spike_sc_resync[h],
                         adopted[h],
                         cmask.counter_reads[h],
                         cmask.instret_reads[h],
                         cmask.masked_values[h]
                         ));
    end
  endfunction

endclass
