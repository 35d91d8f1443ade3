// idscp_top_rtm_csr_data_test: the compares of a CSR mark at the trailing hart (recovery unit
// chapter, Checks at the trailing hart, rule 4; Rollback of a pair): the write data of a CSR
// write (kind 5) and the PC of a mark (kind 4). Pair (1,2) alone runs rtm_csrdata.S, two loops
// each of a DTCM load into t3 (the loop's only register write), four NOPs and a CSR write:
// loop 1 csrw mscratch, t3; loop 2 a branch on t3 to one of two csrwi mscratch, 5 (P2 while the
// word holds its value, P1 eight bytes before it to leave), the same number of records on both
// paths. When the trailing hart has retired IntoLoop records after the loop's mark, the firmware
// arms the two-bit register-file injection of hart 2 (bits 4 and 5, parity unchanged: only the
// pair's checks can see the upset): the load's t3 in hart 2's register file differs from hart
// 1's, while the signatures of the harts' register writes agree (the write's value is the LVQ
// entry's). Loop 1: the trailing hart's CSR write has other write data than the leading hart's
// CSR mark (the same CSR address, PC and class): kind 5. Loop 2: the trailing hart takes the
// other branch, and its record of the same number is the CSR write at P1 where the leading
// hart's mark is at P2 (the same class, address and data): kind 4. When the pair has rolled back
// and runs the loop in step again, the test changes the loop's word through the AXI subordinate
// and both harts leave it.
// Checks: two mismatch events (source ERR_SRC_RTM, corrected, hart 2), kind 5 then kind 4, at the
// PC of the trailing hart's mismatching instruction (loop 1's csrw, loop 2's P1, both found in
// the leading hart's records by their encodings); for each one rollback record of each hart,
// trigger 2, at the common checkpoint, which is the pair's commit point after the loop's load
// (the mismatching instruction's PC less 16 and less 20: the commit point at an LVQ entry);
// the trailing hart's recovery event per rollback, none of the leading hart; both harts'
// records against each other and the leading hart's against the reference model through the
// rollbacks (the re-executions agree; the words' values are the testbench's writes); RTM_STATUS[0]
// with 2 mismatches, last kind 4, at rest; the firmware's last mismatch record (B_STATUS source
// 18, hart 2, B_ADDR P1, B_SYNDROME kind 4); the thread's result, done word and AUX(1) =
// mscratch = 5.
// Faults it catches: a CSR mark whose write data, or whose PC, is not compared (no event, the
// pair's records differ: the trailing hart's CSR write or path is kept), a wrong kind, PC or hart
// in the event or RTM_STATUS, a rollback of one hart only or to another checkpoint than the
// pair's commit point after the load.
class idscp_top_rtm_csr_data_test extends idscp_top_rtm_test;

  localparam word_t CsrdWord1 = 32'h0010_3104;  // rtm_csrdata.S CSRD_WORD1
  localparam word_t CsrdWord2 = 32'h0010_3108;  // CSRD_WORD2
  localparam word_t InsnCsrwT3 = 32'h340E_1073;  // csrw mscratch, t3
  localparam word_t InsnCsrwi5 = 32'h3402_D073;  // csrwi mscratch, 5
  localparam word_t KindSeq = 32'd4;
  localparam word_t KindCsr = 32'd5;
  localparam int unsigned InjBitA = 4;
  localparam int unsigned InjBitB = 5;
  localparam int unsigned IntoLoop = 40;
  localparam int unsigned EventWait = 20000;
  localparam int unsigned RerunWait = 4000;

  int unsigned phase_timeouts = 0;
  int unsigned checks_passed  = 0;

  function new(string name, idscp_top_env env);
    super.new(name, env);
  endfunction

  virtual function void configure();
    super.configure();
    cc_prog = "cc_rtm_mm";
    cmp_prog = "rtm_csrdata";
    hart_mask = 32'h6;
    rtm_pairs = 32'h1;
    use_spike = 1'b0;
    pair_spike = 1'b0;
    check_outputs = 1'b0;
    expected_kinds = '{KindCsr, KindSeq};
  endfunction

  // AUX(1): mscratch after the loops.
  virtual function word_t expected_crc(int unsigned t);
    return 32'd5;
  endfunction

  // The program stores nothing into external memory.
  virtual function void check_stores();
  endfunction

  virtual task before_release();
    super.before_release();
    env.sb.add_shared_word(CsrdWord1);
    env.sb.add_shared_word(CsrdWord2);
  endtask

  function bit chk(bit cond, string id, string msg);
    if (cond) begin
      checks_passed++;
      $display("PASS check %s: %s", id, msg);
    end else begin
      idscp_report::error(name, $sformatf("check %s: %s", id, msg));
    end
    return cond;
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

  // One loop: the injection once the trailing hart is IntoLoop records into it, its mismatch
  // event, the rerun in step, then the loop's word changed.
  task loop_phase(int unsigned k, word_t word);
    int unsigned w = 0;
    idscp_axi_pkg::axi_resp_e resp;
    while (env.cycle() < max_cycles) begin
      int i = mark_index(2, k);
      if (i >= 0 && rtm_sb.kept[2].size() >= i + IntoLoop) break;
      env.wait_cycles(4);
    end
    inject2(2, InjBitA, InjBitB);
    while (rtm_emu_events.size() < k && w < EventWait) begin
      env.wait_cycles(1);
      w++;
    end
    if (w >= EventWait) begin
      phase_timeouts++;
      idscp_report::error(name, $sformatf(
                          "check loop%0d_event: no mismatch event after the injection", k));
    end
    env.wait_cycles(RerunWait);
    env.sb.note_bench_write(word, 32'h0);
    env.host.write32(word, 32'h0, resp);
    void'(idscp_report::check(
        resp == idscp_axi_pkg::AXI_RESP_OKAY,
        name,
        $sformatf(
            "subordinate write of 0x%08h answered %0d", word, resp)
    ));
  endtask

  virtual task during_run();
    loop_phase(1, CsrdWord1);
    loop_phase(2, CsrdWord2);
  endtask

  // Lowest PC of the leading hart's kept records with instruction insn ('1: none).
  function word_t insn_pc(word_t insn);
    word_t pc = '1;
    foreach (rtm_sb.kept[1][i]) begin
      idscp_pkg::retire_t r = rtm_sb.kept[1][i].r;
      if (!r.trap && r.rollback !== 1'b1 && r.insn == insn && r.pc < pc) pc = r.pc;
    end
    return pc;
  endfunction

  virtual task check_end();
    word_t v;
    word_t st;
    word_t a;
    word_t syn;
    word_t pc_ev[2];
    word_t pc_ck[2];
    pc_ev[0] = insn_pc(InsnCsrwT3);
    pc_ev[1] = insn_pc(InsnCsrwi5);  // P1 (P2 lies eight bytes after it)
    pc_ck[0] = pc_ev[0] - 32'd16;
    pc_ck[1] = pc_ev[1] - 32'd20;
    for (int unsigned k = 0; k < 2; k++) begin
      bit ev_ok = k < rtm_emu_events.size();
      string got = "missing";
      if (ev_ok)
        got = $sformatf(
            "hart %0d kind %0d at 0x%08h",
            rtm_emu_events[k].hart,
            rtm_emu_events[k].syndrome[2:0],
            rtm_emu_events[k].addr
        );
      void'(chk(
          ev_ok && rtm_emu_events[k].addr == pc_ev[k] &&
                    rtm_emu_events[k].syndrome[2:0] == expected_kinds[k][2:0] &&
                    rtm_emu_events[k].hart == 2,
          $sformatf(
              "loop%0d_event", k + 1
          ),
          $sformatf(
              "loop %0d: mismatch event %s, expected hart 2, kind %0d at 0x%08h",
              k + 1,
              got,
              expected_kinds[k],
              pc_ev[k])
      ));
      for (int unsigned h = 1; h <= 2; h++) begin
        bit rb_ok = k < env.sb.rb_log[h].size();
        string rb = "missing";
        if (rb_ok)
          rb = $sformatf(
              "trigger %0d at 0x%08h", env.sb.rb_log[h][k].cause, env.sb.rb_log[h][k].pc
          );
        void'(chk(
            rb_ok && env.sb.rb_log[h][k].cause == TrigMismatch &&
                      env.sb.rb_log[h][k].pc == pc_ck[k],
            $sformatf(
                "loop%0d_rollback_hart%0d", k + 1, h
            ),
            $sformatf(
                "loop %0d: hart %0d rollback record %s, expected trigger 2 at 0x%08h %s",
                k + 1,
                h,
                rb,
                pc_ck[k],
                "(the pair's commit point after the loop's load)")
        ));
        if (rb_ok && ev_ok)
          $display(
              "loop %0d: hart %0d rollback record %0d cycles after the mismatch event",
              k + 1,
              h,
              longint'(env.sb.rb_log[h][k].cycle) - longint'(rtm_emu_events[k].cycle)
          );
      end
    end
    void'(chk(
        rollbacks_of(
            1
        ) == 2 && rollbacks_of(
            2
        ) == 2,
        "rollback_count",
        $sformatf(
            "rollback records: hart 1 %0d, hart 2 %0d, expected 2 each",
            rollbacks_of(
                1
            ),
            rollbacks_of(
                2
            ))
    ));
    read_word(RtmMmRecords, v);
    read_word(RtmMmLastStatus, st);
    read_word(RtmMmLastAddr, a);
    read_word(RtmMmLastSyndrome, syn);
    void'(chk(
        v == 2 && ((st >> StSrcLsb) & 32'h1F) == word_t'(idscp_pkg::ERR_SRC_RTM) &&
                  ((st >> StHartLsb) & 32'h7) == 2 && a == pc_ev[1] && syn[2:0] == KindSeq[2:0],
        "firmware_record",
        $sformatf(
            "firmware: %0d mismatch records, the last B_STATUS 0x%08h B_ADDR 0x%08h %s",
            v,
            st,
            a,
            $sformatf(
                "B_SYNDROME 0x%08h; expected 2, source 18, hart 2, 0x%08h, kind 4", syn, pc_ev[1]
            ))
    ));
    void'(chk(
        phase_timeouts == 0,
        "loops_run",
        $sformatf(
            "%0d loops without their mismatch event", phase_timeouts)
    ));
    $display("%0d checks of this test passed", checks_passed);
  endtask

endclass
