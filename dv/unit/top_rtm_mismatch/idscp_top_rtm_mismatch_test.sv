// idscp_top_rtm_mismatch_test: a silent divergence of the trailing hart is found, reported and
// rolled back (recovery unit chapter, Checks at the trailing hart, Rollback of a pair). Pair
// (1,2) alone runs rtm_mm.S, three loops in which every register write feeds one check. When the
// trailing hart has retired the mark of a loop, the firmware arms the register-file injection of
// hart 2 with two bits (4 and 5: the word parity stays right, so nothing but the pair's checks
// can see it): the trailing hart's next register write in the loop is wrong in its register file
// (the program keeps three instructions between a write and its first reader, so that the reader
// takes the word from the register file, not through forwarding or the write-through of the
// write's W cycle). Expected: the store loop a mismatch of kind 1
// (a held store whose data or address differs), the load chase kind 2 (a load address), the
// count-down kind 6 (its register writes differ from the leading hart's at the next commit
// point of the pair, before the commit: the register-write signatures).
// Checks: three mismatch events (source ERR_SRC_RTM, corrected, hart 2) of kinds 1, 2 and 6 in
// that order, each at the PC of the trailing hart's instruction that the chapter names (the
// loop's store, the loop's load, an instruction of the count-down); one rollback
// record of each hart per mismatch, trigger 2, at the common checkpoint (the same PC, the same
// records kept); the trailing hart's corrected recovery event per rollback, none of the leading
// hart; both harts' records against Spike and each other through the rollbacks (the
// re-execution agrees); the buffers in external memory right and every store of the pair
// written over AXI once (the mismatching store and every discarded held store never);
// RTM_STATUS[0] with 3 mismatches and last kind 6 at rest; the firmware's last mismatch record
// (B_STATUS source 18, hart 2, B_ADDR the last event's PC). Figures: cycles from each mismatch
// event to the rollback record of each hart.
// Faults it catches: a comparison that misses a difference of data, address or sequence (no
// event, the pair's records differ, a wrong store in memory); a mismatching store released; a
// rollback of one hart only, or to different checkpoints; a wrong kind or hart in the event; a
// commit of register values that differ between the harts (the count-down's wrong t3 in the
// pair's checkpoint, restored into both harts: the records differ from Spike).
class idscp_top_rtm_mismatch_test extends idscp_top_rtm_test;

  localparam word_t MmBuf1 = 32'h8003_0000;
  localparam word_t MmBuf2 = 32'h8003_2000;
  localparam int unsigned MmWords = 1024;
  localparam int unsigned InjBitA = 4;
  localparam int unsigned InjBitB = 5;
  localparam int unsigned EventWait = 60000;
  // Records of the trailing hart after its mark before the injection is armed (inside the loop).
  localparam int unsigned IntoLoop = 40;

  int unsigned phase_timeouts = 0;

  function new(string name, idscp_top_env env);
    super.new(name, env);
  endfunction

  virtual function void configure();
    super.configure();
    cc_prog = "cc_rtm_mm";
    cmp_prog = "rtm_mm";
    hart_mask = 32'h6;
    rtm_pairs = 32'h1;
    check_outputs = 1'b0;
    expected_kinds = '{32'd1, 32'd2, 32'd6};
  endfunction

  virtual function void store_range(int unsigned t, output word_t lo, output word_t hi);
    lo = MmBuf1;
    hi = MmBuf2 + 4 * MmWords;
  endfunction

  virtual function word_t expected_crc(int unsigned t);
    return 32'd3 * MmWords;
  endfunction

  // Index in hart h's kept records of its store of value m to MARK(1) (-1: none yet).
  function int mark_index(int unsigned h, word_t m);
    foreach (rtm_sb.kept[h][i]) begin
      idscp_pkg::retire_t r = rtm_sb.kept[h][i].r;
      if (!r.trap && r.mem_valid && r.mem_write && r.mem_addr == MarkBase + 4 && r.mem_wdata == m)
        return i;
    end
    return -1;
  endfunction

  virtual task during_run();
    for (int unsigned k = 0; k < expected_kinds.size(); k++) begin
      int unsigned w = 0;
      int i = -1;
      while (env.cycle() < max_cycles) begin
        i = mark_index(2, k + 1);
        if (i >= 0 && rtm_sb.kept[2].size() >= i + IntoLoop) break;
        env.wait_cycles(4);
      end
      inject2(2, InjBitA, InjBitB);
      while (rtm_emu_events.size() <= k && w < EventWait) begin
        env.wait_cycles(1);
        w++;
      end
      if (w >= EventWait) begin
        phase_timeouts++;
        idscp_report::error(name, $sformatf("loop %0d: no mismatch event after the injection", k + 1
                            ));
      end
    end
  endtask

  // PC of the first kept record of the leading hart after its mark m that accesses memory in
  // [lo, hi) (a store when st is set, else a load).
  function word_t access_pc(word_t m, bit st, word_t lo, word_t hi);
    int i = mark_index(1, m);
    if (i < 0) return '1;
    for (int unsigned j = i + 1; j < rtm_sb.kept[1].size(); j++) begin
      idscp_pkg::retire_t r = rtm_sb.kept[1][j].r;
      if (!r.trap && r.mem_valid && r.mem_write == st && r.mem_addr >= lo && r.mem_addr < hi)
        return r.pc;
    end
    return '1;
  endfunction

  virtual task check_end();
    word_t v;
    word_t st;
    word_t a;
    word_t pc_sw = access_pc(1, 1'b1, MmBuf1, MmBuf1 + 4 * MmWords);
    word_t pc_lw = access_pc(2, 1'b0, MmBuf2, MmBuf2 + 4 * MmWords);
    word_t pc3_lo = '1;
    word_t pc3_hi = '0;
    int i3 = mark_index(1, 3);
    int i4 = mark_index(1, 4);
    int unsigned bad = 0;
    if (i3 >= 0 && i4 > i3) begin
      pc3_lo = rtm_sb.kept[1][i3].r.pc;
      pc3_hi = rtm_sb.kept[1][i4].r.pc;
    end
    if (rtm_emu_events.size() == 3) begin
      void'(idscp_report::check(
          rtm_emu_events[0].addr == pc_sw,
          name,
          $sformatf(
              "kind-1 event at 0x%08h, the store loop's store at 0x%08h",
              rtm_emu_events[0].addr,
              pc_sw)
      ));
      void'(idscp_report::check(
          rtm_emu_events[1].addr == pc_lw,
          name,
          $sformatf(
              "kind-2 event at 0x%08h, the chase's load at 0x%08h", rtm_emu_events[1].addr, pc_lw)
      ));
      void'(idscp_report::check(
          rtm_emu_events[2].addr > pc3_lo && rtm_emu_events[2].addr < pc3_hi,
          name,
          $sformatf(
              "kind-6 event at 0x%08h, the count-down lies in (0x%08h, 0x%08h)",
              rtm_emu_events[2].addr,
              pc3_lo,
              pc3_hi)
      ));
    end
    void'(idscp_report::check(
        rollbacks_of(
            1, TrigMismatch
        ) == 3 && rollbacks_of(
            2, TrigMismatch
        ) == 3 && rollbacks_of(
            1
        ) == 3 && rollbacks_of(
            2
        ) == 3,
        name,
        $sformatf(
            "rollback records: hart 1 %0d (%0d of trigger 2), hart 2 %0d (%0d), expected 3 of 2",
            rollbacks_of(
                1
            ),
            rollbacks_of(
                1, TrigMismatch
            ),
            rollbacks_of(
                2
            ),
            rollbacks_of(
                2, TrigMismatch
            ))
    ));
    // Figures: cycles from each mismatch event (first offered at the EMU's port) to the next
    // rollback record of each hart.
    foreach (rtm_emu_events[k]) begin
      longint d[2] = '{-1, -1};
      for (int unsigned h = 1; h <= 2; h++) begin
        foreach (env.sb.rb_log[h][j]) begin
          if (env.sb.rb_log[h][j].cycle < rtm_emu_events[k].cycle) continue;
          d[h-1] = env.sb.rb_log[h][j].cycle - rtm_emu_events[k].cycle;
          break;
        end
      end
      $display("mismatch %0d (kind %0d, cycle %0d): rollback records %0d (trailing) and %0d %s", k,
               rtm_emu_events[k].syndrome[2:0], rtm_emu_events[k].cycle, d[1], d[0],
               "(leading) cycles later");
    end
    for (int unsigned i = 0; i < MmWords; i++) begin
      word_t e1 = (i == 0) ? 32'h0 : 32'd3 * (i + 1);
      if (ext_word(MmBuf1 + 4 * i) != e1 || ext_word(MmBuf2 + 4 * i) != 32'd4) bad++;
    end
    void'(idscp_report::check(
        bad == 0, name, $sformatf("%0d buffer words wrong in external memory", bad)
    ));
    read_word(RtmMmRecords, v);
    read_word(RtmMmLastStatus, st);
    read_word(RtmMmLastAddr, a);
    void'(idscp_report::check(
        v >= 1 && ((st >> StSrcLsb) & 32'h1F) == word_t'(idscp_pkg::ERR_SRC_RTM) &&
            ((st >> StHartLsb) & 32'h7) == 2 && rtm_emu_events.size() != 0 &&
            a == rtm_emu_events[$].addr,
        name,
        $sformatf(
            "firmware: %0d mismatch records, the last B_STATUS 0x%08h B_ADDR 0x%08h", v, st, a)
    ));
  endtask

endclass
