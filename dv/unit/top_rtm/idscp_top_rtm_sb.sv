// idscp_top_rtm_sb: retire-stream scoreboard of the redundant-thread tests (top_rtm_*). It is the
// recovery tests' scoreboard (idscp_top_rcv_sb: the reference model and Spike through every
// rollback, interrupts, restarts) with hart pairs. For a pair that runs in redundant-thread mode
// (set_pair()):
// * the leading hart is checked as every hart is: its reference model, the Spike log of its
//   thread, rollbacks through its undo journal;
// * the trailing hart is stepped through no model: its stores are compared, not performed, and
//   its loads take the leading hart's values, so a model of its own on the shared model memory
//   would apply every store twice and a rollback would restore bytes that the leading hart had
//   already written. Its records are kept, and a rollback record drops the last D of them, as a
//   rollback record of the leading hart drops the last D of the leading hart's kept records;
// * at the end (final_check) the kept records of the two harts must agree one by one in every
//   field but the hart and the cycle (the same instruction stream, the same values: the leading
//   hart's loads, interrupt points and stores), and the trailing hart's kept records are compared
//   with the thread's Spike log as the leading hart's are;
// * rollbacks go in pairs (recovery unit chapter, Rollback of a pair): the k-th rollback record
//   of the leading hart and the k-th of the trailing hart must have the same checkpoint PC, the
//   same trigger code and leave the same number of kept records (the pair's common checkpoint).
//   The leading hart's record (tval = D_L, its records since the common checkpoint) rewinds its
//   model, model memory and Spike position through the undo journal as in the base class; its
//   undone records may hold more register writes than a log (the leading hart keeps none), but
//   at most S stores (its held stores); the trailing hart's undone records at most L - 4 register
//   writes (its log);
// * slack (section Slack and stalls), from the retire streams after every record of the pair:
//   the leading hart's lead in records (the lag, at most 128), in records that make a load value
//   queue entry (loads, AMO, LR, SC, stores performed after commit, access faults, interrupts,
//   reads of the non-deterministic CSRs, and the marks: a trap by the instruction's own
//   exception, an MRET, a CSR write, and the first record after K records without an entry,
//   held stores not counted, K = RCV_INTERVAL's reset value L / 2; at most Q) and in stores that
//   make a store compare queue entry (at most C). Both harts' records are classified alike, the
//   count since the last entry starting again at a pair reset and at a rollback (where the
//   design's count may go on, the marks counted here are fewer: the bound is then checked on
//   fewer entries, never on more).
// A record that a later rollback drops is never compared between the harts: a divergence that
// the design detects and rolls back is the mode's function. A restart pulse of either hart of a
// pair is a pair reset (pulse_restart(), from the probes): both harts' kept records and counts
// start again with the first record after it (the model of a restarted hart restarts as in the
// base class).
// The trailing hart of a pair runs its thread with the leading hart's mhartid, so its exit store
// is to the thread's exit word (the leading hart's): that record ends the hart's run as a hart's
// own exit word does (tohost_seen, exit_seen).
// Out of step (set_out_of_step(), before a restart of one hart of a pair alone): the chapter
// leaves the pair's results undefined until both harts are restarted together (Start, stop,
// restart). From then on the records of both harts are counted (marks, exit words, rollback
// records for the event checks) but not checked, until each hart's first record after its
// restart pulse that follows rejoin() (the test's restart of both harts together); the leading
// hart's model restarts there as after every restart, and its Spike comparison has ended.
class idscp_top_rtm_sb extends idscp_top_rcv_sb;

  typedef struct {
    longint unsigned cycle;
    word_t pc;
    word_t cause;
    int unsigned undone;
    int unsigned kept;  // records of the hart kept after it
  } pair_rb_t;

  int unsigned lead_of[MaxHarts];  // trailing hart -> its leading hart (0: not a trailing hart)
  int unsigned trail_of[MaxHarts];  // leading hart -> its trailing hart (0: not a leading hart)
  idscp_top_retire_item kept[MaxHarts][$];  // records of a pair's hart not undone by a rollback
  bit kept_lvq[MaxHarts][$];  // per kept record: it makes (consumes) an LVQ entry
  pair_rb_t pair_rb[MaxHarts][$];
  idscp_spike_log trail_spike[MaxHarts];  // Spike log of the trailing hart's thread
  int unsigned pair_compared[MaxHarts];  // per trailing hart: records compared with the leading's
  int unsigned pair_mismatches[MaxHarts];
  bit pair_checked[MaxHarts];
  // Fields compared between the pair's records and with Spike at the end: with compare_values = 0
  // only PC, instruction, trap and memory access kind and address (a test whose pair reads words
  // that another master rewrites compares the values itself).
  bit compare_values = 1'b1;
  // Slack of each pair in the retire streams: per hart the kept records that make an LVQ entry
  // and those that make an SCQ entry, and per trailing hart the largest lead of its leading hart
  // in each and in records (sampled after every record of either hart), with the bounds.
  int unsigned n_lvq[MaxHarts];
  int unsigned n_scq[MaxHarts];
  int unsigned since_entry[MaxHarts];  // records since the last LVQ entry (held stores apart)
  int unsigned mark_interval;  // K: records without an entry before an interval mark
  int unsigned max_lvq_slack[MaxHarts];
  int unsigned max_scq_slack[MaxHarts];
  int unsigned max_rec_slack[MaxHarts];
  int unsigned lvq_entries = 0;
  int unsigned scq_entries = 0;
  localparam int unsigned MaxLag = 128;
  int unsigned slack_errors = 0;
  // Pair resets (restart pulses) not yet applied, per leading hart, with the pulse's cycle.
  bit pair_reset_pending[MaxHarts];
  longint unsigned pair_reset_cycle[MaxHarts];
  int unsigned pair_resets[MaxHarts];
  // Out of step (see the header): per leading hart the flag, the rejoin and its cycle; per hart
  // the cycle of its restart pulse after the rejoin (0: none yet) and its records counted only.
  bit out_of_step[MaxHarts];
  bit rejoin_set[MaxHarts];
  longint unsigned rejoin_cycle[MaxHarts];
  longint unsigned back_cycle[MaxHarts];
  int unsigned unchecked[MaxHarts];
  // Per hart: the cycle of its latest record that stores its thread's exit word (0: none).
  longint unsigned last_exit_cycle[MaxHarts];

  function new(string name, idscp_ref_pkg::idscp_ref_mem mem, idscp_top_cov cov);
    super.new(name, mem, cov);
    foreach (lead_of[h]) begin
      lead_of[h] = 0;
      trail_of[h] = 0;
      trail_spike[h] = null;
      pair_compared[h] = 0;
      pair_mismatches[h] = 0;
      pair_checked[h] = 1'b0;
      n_lvq[h] = 0;
      n_scq[h] = 0;
      since_entry[h] = 0;
      pair_reset_pending[h] = 1'b0;
      pair_reset_cycle[h] = 0;
      pair_resets[h] = 0;
      out_of_step[h] = 1'b0;
      rejoin_set[h] = 1'b0;
      rejoin_cycle[h] = 0;
      back_cycle[h] = 0;
      unchecked[h] = 0;
      last_exit_cycle[h] = 0;
      max_lvq_slack[h] = 0;
      max_scq_slack[h] = 0;
      max_rec_slack[h] = 0;
    end
    lvq_entries   = mem.cfg.rtm_lvq_entries;
    scq_entries   = mem.cfg.rtm_scq_entries;
    mark_interval = mem.cfg.rcv_log_entries / 2;
  endfunction

  // A CSR instruction on a CSR whose reads the trailing hart takes from the LVQ (mhartid, mip,
  // the machine and unprivileged counters and their high halves).
  static function bit nondet_csr(word_t insn);
    logic [11:0] a = insn[31:20];
    if (insn[1:0] != 2'b11 || insn[6:0] != 7'h73 || insn[14:12] == 3'b000 || insn[14:12] == 3'b100)
      return 1'b0;
    return a == 12'hF14 || a == 12'h344 || (a >= 12'hB00 && a <= 12'hB1F) ||
        (a >= 12'hB80 && a <= 12'hB9F) || (a >= 12'hC00 && a <= 12'hC1F) ||
        (a >= 12'hC80 && a <= 12'hC9F);
  endfunction

  // The record makes an LVQ entry (as a record of the leading hart) or consumes one.
  static function bit lvq_kind(idscp_pkg::retire_t r);
    idscp_pkg::region_e g;
    if (r.rollback === 1'b1) return 1'b0;
    if (r.trap) begin
      return r.cause[31] || r.cause == word_t'(idscp_riscv_pkg::EXC_LOAD_ACCESS) ||
          r.cause == word_t'(idscp_riscv_pkg::EXC_STORE_ACCESS);
    end
    if (nondet_csr(r.insn)) return 1'b1;
    if (!r.mem_valid) return 1'b0;
    if (!r.mem_write || (r.insn[1:0] == 2'b11 && r.insn[6:0] == 7'h2F)) return 1'b1;
    g = idscp_pkg::decode_region(r.mem_addr);
    return g == idscp_pkg::REGION_SHARED || g == idscp_pkg::REGION_PRIVATE ||
        g == idscp_pkg::REGION_AXIS || g == idscp_pkg::REGION_FAST_PAGE;
  endfunction

  // The record makes an SCQ entry (a held store that retires at W without a park).
  static function bit scq_kind(idscp_pkg::retire_t r);
    return r.rollback !== 1'b1 && !r.trap && r.mem_valid && r.mem_write && !lvq_kind(r);
  endfunction

  // A CSR instruction that writes a CSR (CSRRW and CSRRWI always; the set and clear forms with a
  // source other than x0 or an immediate other than 0).
  static function bit csr_write(word_t insn);
    if (insn[1:0] != 2'b11 || insn[6:0] != 7'h73) return 1'b0;
    case (insn[14:12])
      3'b001, 3'b101: return 1'b1;
      3'b010, 3'b011, 3'b110, 3'b111: return insn[19:15] != 5'd0;
      default: return 1'b0;
    endcase
  endfunction

  // The record is a CSR mark (a record with a CSR effect that makes no other entry): a trap by
  // the instruction's own exception, an MRET, a CSR write.
  static function bit csr_mark(idscp_pkg::retire_t r);
    if (r.rollback === 1'b1 || lvq_kind(r)) return 1'b0;
    if (r.trap) return 1'b1;
    return r.insn == idscp_riscv_pkg::INSN_MRET || csr_write(r.insn);
  endfunction

  // The next record r of hart h makes (consumes) an LVQ entry: an access, fault, interrupt or
  // CSR entry, a CSR mark, or an interval mark (the first record after K records without an
  // entry, held stores apart).
  protected function bit makes_entry(int unsigned h, idscp_pkg::retire_t r);
    if (r.rollback === 1'b1) return 1'b0;
    if (lvq_kind(r) || csr_mark(r)) begin
      since_entry[h] = 0;
      return 1'b1;
    end
    if (scq_kind(r)) return 1'b0;
    if (since_entry[h] >= mark_interval) begin
      since_entry[h] = 0;
      return 1'b1;
    end
    since_entry[h]++;
    return 1'b0;
  endfunction

  // Kept-record counts of hart h: a record enters (dir = 1) or is dropped (dir = -1).
  protected function void count_kept(int unsigned h, bit lvq, bit scq, int dir);
    if (lvq) n_lvq[h] += dir;
    if (scq) n_scq[h] += dir;
  endfunction

  // A record of hart h kept, and one dropped by a rollback.
  protected function void push_kept(int unsigned h, idscp_top_retire_item it);
    bit e = makes_entry(h, it.r);
    kept[h].push_back(it);
    kept_lvq[h].push_back(e);
    count_kept(h, e, scq_kind(it.r), 1);
  endfunction

  protected function void pop_kept(int unsigned h);
    idscp_top_retire_item x = kept[h].pop_back();
    bit e = kept_lvq[h].pop_back();
    count_kept(h, e, scq_kind(x.r), -1);
  endfunction

  protected function void clear_counts(int unsigned h);
    n_lvq[h] = 0;
    n_scq[h] = 0;
    kept_lvq[h].delete();
    since_entry[h] = 0;
  endfunction

  protected static function int unsigned lead_by(int unsigned a, int unsigned b);
    return (a > b) ? a - b : 0;
  endfunction

  protected function void sample_slack(int unsigned t, longint unsigned cycle);
    int unsigned l = lead_of[t];
    int unsigned vl;
    int unsigned vs;
    int unsigned vr;
    // Between the two rollback records of a pair the kept counts belong to different points.
    if (pair_rb[l].size() != pair_rb[t].size()) return;
    vl = lead_by(n_lvq[l], n_lvq[t]);
    vs = lead_by(n_scq[l], n_scq[t]);
    vr = lead_by(kept[l].size(), kept[t].size());
    if (vl > max_lvq_slack[t]) max_lvq_slack[t] = vl;
    if (vs > max_scq_slack[t]) max_scq_slack[t] = vs;
    if (vr > max_rec_slack[t]) max_rec_slack[t] = vr;
    num_checks++;
    if (vl > lvq_entries || vs > scq_entries || vr > MaxLag) begin
      num_mismatches++;
      if (slack_errors++ < 3)
        idscp_report::error(name, $sformatf(
                            {
                              "check pair_slack: pair (%0d,%0d) cycle %0d: ",
                              "the leading hart leads by %0d %s"
                            },
                            l,
                            t,
                            cycle,
                            vr,
                            $sformatf(
                                "records, %0d LVQ and %0d SCQ entries (bounds %0d, %0d, %0d)",
                                vl,
                                vs,
                                MaxLag,
                                lvq_entries,
                                scq_entries
                            )
                            ));
    end
  endfunction

  // Harts lead and trail run as one redundant pair; log: the thread's Spike log for the trailing
  // hart (null: no Spike comparison of it).
  function void set_pair(int unsigned lead, int unsigned trail, idscp_spike_log log);
    lead_of[trail] = lead;
    trail_of[lead] = trail;
    trail_spike[trail] = log;
    kept[lead].delete();
    kept[trail].delete();
    clear_counts(lead);
    clear_counts(trail);
    pair_rb[lead].delete();
    pair_rb[trail].delete();
  endfunction

  function void clear_pair(int unsigned lead);
    int unsigned trail = trail_of[lead];
    if (trail == 0) return;
    lead_of[trail] = 0;
    trail_of[lead] = 0;
  endfunction

  function bit is_trailing(int unsigned h);
    return h < MaxHarts && lead_of[h] != 0;
  endfunction

  function bit in_pair(int unsigned h);
    return h < MaxHarts && (lead_of[h] != 0 || trail_of[h] != 0);
  endfunction

  protected function void pair_rollback(int unsigned h, idscp_top_retire_item it);
    pair_rb_t rb;
    int unsigned d = it.r.tval;
    rb.cycle = it.cycle;
    rb.pc = it.r.pc;
    rb.cause = it.r.cause;
    rb.undone = d;
    num_checks++;
    if (d > kept[h].size()) begin
      num_mismatches++;
      idscp_report::error(name, $sformatf(
                          "hart %0d (cycle %0d): rollback undoes %0d records, %0d are kept",
                          h,
                          it.cycle,
                          d,
                          kept[h].size()
                          ));
      d = kept[h].size();
    end else if (d != 0 && kept[h][kept[h].size()-d].r.pc !== it.r.pc) begin
      num_mismatches++;
      idscp_report::error(name, $sformatf(
                          "hart %0d (cycle %0d): rollback to 0x%08h, the first undone record at %s",
                          h,
                          it.cycle,
                          it.r.pc,
                          $sformatf(
                              "0x%08h", kept[h][kept[h].size()-d].r.pc
                          )
                          ));
    end
    repeat (d) pop_kept(h);
    since_entry[h] = 0;
    rb.kept = kept[h].size();
    pair_rb[h].push_back(rb);
  endfunction

  // A record of the trailing hart of a pair: kept, or a rollback record.
  protected function void trailing_record(int unsigned h, idscp_top_retire_item it);
    idscp_pkg::retire_t d = it.r;
    if (restart_pending[h]) begin
      restart_pending[h] = 1'b0;
      restarts[h]++;
    end
    if (d.rollback === 1'b1) begin
      rcv_rollback_t rb;
      rb.cycle = it.cycle;
      rb.pc = d.pc;
      rb.cause = d.cause;
      rb.undone = d.tval;
      rb.record = retired[h];
      rb.reg_writes = 0;
      rb.stores = 0;
      rb_log[h].push_back(rb);
      rollbacks[h]++;
      discarded[h] += d.tval;
      num_checks++;
      if (d.cause < RcvCauseMin || d.cause > RcvCauseMax || d.trap !== 1'b1 || d.insn !== '0 ||
          d.rd_we !== 1'b0 || d.mem_valid !== 1'b0) begin
        num_mismatches++;
        idscp_report::error(
            name, $sformatf(
            "hart %0d (cycle %0d): rollback record fields: %s", h, it.cycle, it.convert2string()));
      end
      trailing_bound(h, it);
      pair_rollback(h, it);
      return;
    end
    if (retired[h] == 0) first_cycle[h] = it.cycle;
    last_cycle[h] = it.cycle;
    last_rec[h]   = d;
    retired[h]++;
    if (d.trap) traps[h]++;
    if (d.trap && d.cause[31]) irqs[h]++;
    note_events(h, it);
    note_thread_exit(h, it);
    push_kept(h, it);
    sample_slack(h, it.cycle);
  endfunction

  // Thread id of hart h: its own, or the leading hart's for a trailing hart.
  function int unsigned thread_id(int unsigned h);
    return is_trailing(h) ? lead_of[h] : h;
  endfunction

  // A store of hart h to its thread's exit word: the hart's run has ended (its exit word, for a
  // trailing hart the thread's, as the base class's note_events takes a hart's own).
  protected function void note_thread_exit(int unsigned h, idscp_top_retire_item it);
    idscp_pkg::retire_t d = it.r;
    if (h == 0 || h >= MaxHarts || d.trap || !d.mem_valid || !d.mem_write || d.mem_be != 4'hF)
      return;
    if (d.mem_addr != ExitBase + 4 * thread_id(h)) return;
    last_exit_cycle[h] = it.cycle;
    if (exit_seen[h]) return;
    exit_seen[h] = 1'b1;
    if (!tohost_seen[h]) begin
      tohost_seen[h]  = 1'b1;
      tohost_value[h] = d.mem_wdata;
    end
  endfunction

  // A record of a hart of a pair that is out of step: counted, not checked (see the header).
  protected function void count_only(int unsigned h, idscp_top_retire_item it);
    idscp_pkg::retire_t d = it.r;
    unchecked[h]++;
    if (d.rollback === 1'b1) begin
      rcv_rollback_t rb;
      rb.cycle = it.cycle;
      rb.pc = d.pc;
      rb.cause = d.cause;
      rb.undone = d.tval;
      rb.record = retired[h];
      rb.reg_writes = 0;
      rb.stores = 0;
      rb_log[h].push_back(rb);
      rollbacks[h]++;
      discarded[h] += d.tval;
      return;
    end
    if (retired[h] == 0) first_cycle[h] = it.cycle;
    last_cycle[h] = it.cycle;
    last_rec[h]   = d;
    retired[h]++;
    if (d.trap) traps[h]++;
    if (d.trap && d.cause[31]) irqs[h]++;
    note_events(h, it);
    note_thread_exit(h, it);
  endfunction

  // Rollback record of the leading hart of a pair: the base class's rollback through the undo
  // journal (idscp_top_retire_sb::rcv_record), with the leading hart's bound (at most S stores
  // undone, no log bound).
  protected function void leading_rollback(int unsigned h, idscp_top_retire_item it);
    idscp_pkg::retire_t d = it.r;
    rcv_rollback_t rb;
    int unsigned depth = journal[h].entries.size();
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
      return;
    end
    if (d.tval > depth) begin
      rb_log[h].push_back(rb);
      rcv_fail(h, it, $sformatf("rollback undoes %0d records, the journal holds %0d", d.tval, depth
               ));
      return;
    end
    journal[h].count_newest(d.tval, rb.reg_writes, rb.stores);
    rb_log[h].push_back(rb);
    num_checks++;
    if (rb.stores > rcv_log_entries / 2) begin
      num_mismatches++;
      idscp_report::error(name, $sformatf(
                          "hart %0d (cycle %0d): rollback undoes %0d stores (at most %0d held)",
                          h,
                          it.cycle,
                          rb.stores,
                          rcv_log_entries / 2
                          ));
    end
    if (d.tval != 0) rollback(h, journal[h].entries[depth-d.tval].index, it.cycle);
    else rollbacks[h]++;
    if (diverged[h]) return;
    model[h].resv_valid = 1'b0;
    irq_since_lr[h] = 1'b1;
    if (tohost_seen[h] || exit_seen[h]) spike_done[h] = 1'b1;
    num_checks++;
    if (model[h].pc !== d.pc)
      rcv_fail(h, it, $sformatf("rollback PC, the model resumes at 0x%08h", model[h].pc));
  endfunction

  // The trailing hart's undone records hold at most L - 4 register writes (its log).
  protected function void trailing_bound(int unsigned h, idscp_top_retire_item it);
    int unsigned n = 0;
    int unsigned d = (it.r.tval > kept[h].size()) ? kept[h].size() : it.r.tval;
    for (int unsigned i = kept[h].size() - d; i < kept[h].size(); i++) begin
      idscp_pkg::retire_t r = kept[h][i].r;
      if (!r.trap && r.rd_we && r.rd != 0) n++;
    end
    num_checks++;
    if (n > rcv_log_entries - 4) begin
      num_mismatches++;
      idscp_report::error(name, $sformatf(
                          "hart %0d (cycle %0d): rollback undoes %0d register writes (at most %0d)",
                          h,
                          it.cycle,
                          n,
                          rcv_log_entries - 4
                          ));
    end
  endfunction

  // Restart pulse of hart h in cycle c (the probes): a pair reset of its pair.
  function void pulse_restart(int unsigned h, longint unsigned c);
    int unsigned l;
    if (!in_pair(h)) return;
    l = is_trailing(h) ? lead_of[h] : h;
    pair_reset_pending[l] = 1'b1;
    pair_reset_cycle[l] = c;
    if (out_of_step[l] && rejoin_set[l] && c >= rejoin_cycle[l] && back_cycle[h] == 0)
      back_cycle[h] = c;
  endfunction

  // The pair of leading hart l goes out of step now (a restart of one of its harts alone
  // follows): its records are counted only, until rejoin() and the restart of both harts.
  function void set_out_of_step(int unsigned l);
    int unsigned t = trail_of[l];
    if (t == 0) return;
    out_of_step[l] = 1'b1;
    rejoin_set[l]  = 1'b0;
    back_cycle[l]  = 0;
    back_cycle[t]  = 0;
    if (spike[l] != null) spike_ended[l] = 1'b1;
  endfunction

  // Both harts of the pair of leading hart l are restarted together from cycle c on: each hart
  // is checked again from its first record after its restart pulse.
  function void rejoin(int unsigned l, longint unsigned c);
    rejoin_set[l]   = 1'b1;
    rejoin_cycle[l] = c;
  endfunction

  // Hart h of a pair out of step: 1 while its records are counted only.
  protected function bit unchecked_record(int unsigned h, idscp_top_retire_item it);
    int unsigned l = is_trailing(h) ? lead_of[h] : h;
    int unsigned t = trail_of[l];
    if (!out_of_step[l]) return 1'b0;
    if (back_cycle[h] == 0 || it.cycle <= back_cycle[h]) return 1'b1;
    if (back_cycle[l] != 0 && back_cycle[t] != 0) out_of_step[l] = 1'b0;
    return 1'b0;
  endfunction

  // Ends the pair of leading hart l (its RTM_CTRL bit cleared): its records are compared now, and
  // both harts are checked as harts alone from then on (the test restarts them).
  function void end_pair(int unsigned l);
    int unsigned t = trail_of[l];
    if (t == 0) return;
    check_pair(t);
    spike[t] = null;
    clear_pair(l);
  endfunction

  protected function void apply_pair_reset(int unsigned h, longint unsigned c);
    int unsigned l = is_trailing(h) ? lead_of[h] : h;
    if (!pair_reset_pending[l] || c <= pair_reset_cycle[l]) return;
    pair_reset_pending[l] = 1'b0;
    pair_resets[l]++;
    kept[l].delete();
    kept[trail_of[l]].delete();
    clear_counts(l);
    clear_counts(trail_of[l]);
  endfunction

  virtual function void check(idscp_top_retire_item it);
    int unsigned h = it.r.hart;
    if (in_pair(h)) begin
      if (unchecked_record(h, it)) begin
        count_only(h, it);
        return;
      end
      apply_pair_reset(h, it.cycle);
    end
    if (is_trailing(h)) begin
      trailing_record(h, it);
      return;
    end
    if (h < MaxHarts && trail_of[h] != 0 && it.r.rollback === 1'b1) begin
      if (model[h] != null && !diverged[h]) begin
        leading_rollback(h, it);
      end else begin
        // A diverged hart's model no longer follows; the record is still counted.
        rcv_rollback_t rb;
        rb.cycle = it.cycle;
        rb.pc = it.r.pc;
        rb.cause = it.r.cause;
        rb.undone = it.r.tval;
        rb.record = retired[h];
        rb.reg_writes = 0;
        rb.stores = 0;
        rb_log[h].push_back(rb);
      end
      pair_rollback(h, it);
      return;
    end
    super.check(it);
    note_thread_exit(h, it);
    if (h < MaxHarts && trail_of[h] != 0) begin
      push_kept(h, it);
      sample_slack(trail_of[h], it.cycle);
    end
  endfunction

  // Fields of two records of a pair that differ ("" when they agree).
  function string pair_diff(idscp_pkg::retire_t l, idscp_pkg::retire_t t);
    if (l.pc !== t.pc) return "PC";
    if (l.insn !== t.insn) return "instruction";
    if (l.trap !== t.trap || (l.trap && l.cause !== t.cause)) return "trap or cause";
    if (l.trap && compare_values && l.tval !== t.tval) return "mtval";
    if (l.priv !== t.priv) return "privilege";
    if (l.rd_we !== t.rd_we || (l.rd_we && l.rd !== t.rd)) return "destination register";
    if (compare_values && l.rd_we && l.rd_wdata !== t.rd_wdata) return "destination value";
    if (l.mem_valid !== t.mem_valid) return "memory access";
    if (l.mem_valid && (l.mem_write !== t.mem_write || l.mem_addr !== t.mem_addr ||
                        l.mem_be !== t.mem_be))
      return "memory access";
    if (l.mem_valid && l.mem_write && compare_values && (l.mem_wdata & be_mask(
            l.mem_be
        )) !== (t.mem_wdata & be_mask(
            t.mem_be
        )))
      return "store data";
    return "";
  endfunction

  // The kept records of trailing hart t against those of its leading hart, and against the
  // thread's Spike log.
  function void check_pair(int unsigned t);
    int unsigned l = lead_of[t];
    int unsigned n = (kept[l].size() < kept[t].size()) ? kept[l].size() : kept[t].size();
    int unsigned bad = 0;
    pair_checked[t] = 1'b1;
    num_checks++;
    if (kept[l].size() != kept[t].size()) begin
      num_mismatches++;
      idscp_report::error(name, $sformatf(
                          {
                            "check pair_records: pair (%0d,%0d): %0d records kept of the ",
                            "leading hart, ",
                            "%0d of the %s"
                          },
                          l,
                          t,
                          kept[l].size(),
                          kept[t].size(),
                          "trailing"
                          ));
    end
    for (int unsigned i = 0; i < n; i++) begin
      string what = pair_diff(kept[l][i].r, kept[t][i].r);
      pair_compared[t]++;
      if (what == "") continue;
      pair_mismatches[t]++;
      if (bad++ < 3) begin
        idscp_report::error(
            name, $sformatf(
            "check pair_records: pair (%0d,%0d) record %0d: %s differs", l, t, i, what));
        $display("    leading  (cycle %0d): %s", kept[l][i].cycle, kept[l][i].convert2string());
        $display("    trailing (cycle %0d): %s", kept[t][i].cycle, kept[t][i].convert2string());
      end
    end
    num_mismatches += bad;
    num_checks++;
    if (pair_rb[l].size() != pair_rb[t].size()) begin
      num_mismatches++;
      idscp_report::error(name, $sformatf(
                          {
                            "check pair_rollbacks: pair (%0d,%0d): %0d rollback records of ",
                            "the leading ",
                            "hart, %0d of the %s"
                          },
                          l,
                          t,
                          pair_rb[l].size(),
                          pair_rb[t].size(),
                          "trailing"
                          ));
    end
    foreach (pair_rb[l][k]) begin
      if (k >= pair_rb[t].size()) break;
      num_checks++;
      if (pair_rb[l][k].pc !== pair_rb[t][k].pc || pair_rb[l][k].cause !== pair_rb[t][k].cause ||
          pair_rb[l][k].kept != pair_rb[t][k].kept) begin
        num_mismatches++;
        idscp_report::error(name, $sformatf(
                            {
                              "check pair_rollbacks: pair (%0d,%0d) rollback %0d: ",
                              "%s 0x%08h cause %0d ",
                              "keeps %0d, %s"
                            },
                            l,
                            t,
                            k,
                            "leading",
                            pair_rb[l][k].pc,
                            pair_rb[l][k].cause,
                            pair_rb[l][k].kept,
                            $sformatf(
                                "trailing 0x%08h cause %0d keeps %0d",
                                pair_rb[t][k].pc,
                                pair_rb[t][k].cause,
                                pair_rb[t][k].kept
                            )
                            ));
      end
    end
    if (pair_mismatches[t] != 0)
      idscp_report::error(name, $sformatf(
                          "check pair_records: pair (%0d,%0d): %0d of %0d records differ",
                          l,
                          t,
                          pair_mismatches[t],
                          n
                          ));
    // The trailing hart against Spike: a record that differs from the leading hart's is reported
    // above (the leading hart is compared with Spike record by record), so the walk runs only
    // over a stream equal to the leading hart's, where it checks the bench's pairing itself.
    if (trail_spike[t] == null || pair_mismatches[t] != 0) return;
    // The thread's Spike log over the trailing hart's kept records, with the flags of the walk
    // starting afresh (the records are those of one run from the hart's start).
    spike[t] = trail_spike[t];
    spike[t].rewind();
    cmask.start_hart(t, spike[t].boot_records);
    spike_in_handler[t] = 1'b0;
    spike_after_exc[t] = 1'b0;
    irq_since_lr[t] = 1'b0;
    spike_diverged[t] = 1'b0;
    spike_done[t] = 1'b0;
    spike_ended[t] = 1'b0;
    foreach (kept[t][i]) begin
      idscp_pkg::retire_t d = kept[t][i].r;
      if (spike_diverged[t] || spike_done[t] || spike_ended[t]) break;
      if (compare_values) spike_step(t, kept[t][i]);
      if (!d.trap && d.mem_valid && d.mem_write && d.mem_addr == ExitBase + 4 * l)
        spike_done[t] = 1'b1;
    end
    if (!compare_values) spike[t] = null;
  endfunction

  virtual function void final_check();
    foreach (lead_of[t]) if (lead_of[t] != 0 && model[t] != null) check_pair(t);
    super.final_check();
  endfunction

  virtual function void report();
    super.report();
    foreach (lead_of[t]) begin
      if (lead_of[t] == 0) continue;
      idscp_report::info(name, $sformatf(
                         "pair (%0d,%0d): %0d records of the trailing hart compared with %s, %s",
                         lead_of[t],
                         t,
                         pair_compared[t],
                         "the leading hart's",
                         $sformatf(
                             "%0d with Spike; %0d and %0d rollbacks",
                             spike_checked[t],
                             pair_rb[lead_of[t]].size(),
                             pair_rb[t].size()
                         )
                         ));
      idscp_report::info(name, $sformatf(
                         "pair (%0d,%0d): largest lead %0d records, %0d LVQ and %0d SCQ entries",
                         lead_of[t],
                         t,
                         max_rec_slack[t],
                         max_lvq_slack[t],
                         max_scq_slack[t]
                         ));
    end
  endfunction

endclass
