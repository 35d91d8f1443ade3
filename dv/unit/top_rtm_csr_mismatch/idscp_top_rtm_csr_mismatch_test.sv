// idscp_top_rtm_csr_mismatch_test: a mismatch of kind 5, the CSR address of a non-deterministic
// CSR read (recovery unit chapter, Checks at the trailing hart, rule 3; Rollback of a pair).
// Pair (1,2) alone runs rtm_csr.S: a loop of a DTCM load of RTM_CSR_FLAG (0), four NOPs, a
// branch out when it is not 0 and a read of mcycle into x0; after the loop a read of minstret.
// When the trailing hart has retired 40 records after its mark, the firmware arms the two-bit
// register-file injection of hart 2 (bits 4 and 5, parity unchanged): the loop's only register
// write, the load, gives the trailing hart t3 = 0x30 (the NOPs make the branch read it from the
// register file), so it leaves the loop, and its read of minstret has the record number of the
// leading hart's read of mcycle (a CSR entry of another address). When the pair has rolled back
// and runs the loop again in step, the test writes 1 to RTM_CSR_FLAG through the AXI
// subordinate and both harts leave the loop.
// Checks: one mismatch event (source ERR_SRC_RTM, corrected, hart 2) of kind 5 at the PC of the
// trailing hart's read of minstret; one rollback record of each hart, trigger 2, at the common
// checkpoint (the same PC, the same records kept, idscp_top_rtm_sb); the trailing hart's
// recovery event, none of the leading hart; both harts' records against each other and the
// leading hart's against the reference model through the rollback (the re-execution agrees;
// the flag's value is a word that the testbench writes); RTM_STATUS[0] with 1 mismatch, kind 5,
// at rest; the firmware's mismatch record (B_STATUS source 18, hart 2, B_ADDR and B_SYNDROME
// kind 5); the thread's result, done word and AUX(1) = 1 (t3 at the loop's end).
// Faults it catches: a CSR read whose address is not compared (no event, the harts' records
// differ), a wrong kind in the event or in RTM_STATUS, a rollback of one hart only.
class idscp_top_rtm_csr_mismatch_test extends idscp_top_rtm_test;

  localparam word_t CsrFlag = 32'h0010_3100;  // rtm_test.h RTM_CSR_FLAG
  localparam word_t InsnMinstret = 32'hB020_2F73;  // csrr t5, minstret
  localparam word_t KindCsr = 32'd5;
  localparam int unsigned InjBitA = 4;
  localparam int unsigned InjBitB = 5;
  localparam int unsigned IntoLoop = 40;
  localparam int unsigned EventWait = 20000;
  localparam int unsigned RerunWait = 4000;

  int unsigned phase_timeouts = 0;

  function new(string name, idscp_top_env env);
    super.new(name, env);
  endfunction

  virtual function void configure();
    super.configure();
    cc_prog = "cc_rtm_mm";
    cmp_prog = "rtm_csr";
    hart_mask = 32'h6;
    rtm_pairs = 32'h1;
    use_spike = 1'b0;
    pair_spike = 1'b0;
    check_outputs = 1'b0;
    expected_kinds = '{KindCsr};
  endfunction

  virtual function word_t expected_crc(int unsigned t);
    return 32'd1;
  endfunction

  // The program stores nothing into external memory.
  virtual function void check_stores();
  endfunction

  virtual task before_release();
    super.before_release();
    env.sb.add_shared_word(CsrFlag);
  endtask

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
    int unsigned w = 0;
    idscp_axi_pkg::axi_resp_e resp;
    while (env.cycle() < max_cycles) begin
      int i = mark_index(2, 1);
      if (i >= 0 && rtm_sb.kept[2].size() >= i + IntoLoop) break;
      env.wait_cycles(4);
    end
    inject2(2, InjBitA, InjBitB);
    while (rtm_emu_events.size() == 0 && w < EventWait) begin
      env.wait_cycles(1);
      w++;
    end
    if (w >= EventWait) begin
      phase_timeouts++;
      idscp_report::error(name, "no mismatch event after the injection");
    end
    // The pair rolls back and runs the loop again in step; then the flag ends it.
    env.wait_cycles(RerunWait);
    env.sb.note_bench_write(CsrFlag, 32'h1);
    env.host.write32(CsrFlag, 32'h1, resp);
    void'(idscp_report::check(
        resp == idscp_axi_pkg::AXI_RESP_OKAY,
        name,
        $sformatf(
            "subordinate write of 0x%08h answered %0d", CsrFlag, resp)
    ));
  endtask

  // PC of the leading hart's read of minstret (after the loop).
  function word_t minstret_pc();
    foreach (rtm_sb.kept[1][i]) begin
      idscp_pkg::retire_t r = rtm_sb.kept[1][i].r;
      if (!r.trap && r.insn == InsnMinstret) return r.pc;
    end
    return '1;
  endfunction

  virtual task check_end();
    word_t v;
    word_t st;
    word_t a;
    word_t syn;
    word_t pc = minstret_pc();
    if (rtm_emu_events.size() != 0) begin
      void'(idscp_report::check(
          rtm_emu_events[0].addr == pc,
          name,
          $sformatf(
              "kind-5 event at 0x%08h, the read of minstret at 0x%08h", rtm_emu_events[0].addr, pc)
      ));
      foreach (env.sb.rb_log[2][j]) begin
        if (env.sb.rb_log[2][j].cycle < rtm_emu_events[0].cycle) continue;
        $display("mismatch (kind %0d, cycle %0d): trailing rollback record %0d cycles later",
                 rtm_emu_events[0].syndrome[2:0], rtm_emu_events[0].cycle,
                 env.sb.rb_log[2][j].cycle - rtm_emu_events[0].cycle);
        break;
      end
    end
    void'(idscp_report::check(
        rollbacks_of(
            1, TrigMismatch
        ) == 1 && rollbacks_of(
            2, TrigMismatch
        ) == 1 && rollbacks_of(
            1
        ) == 1 && rollbacks_of(
            2
        ) == 1,
        name,
        $sformatf(
            "rollback records: hart 1 %0d (%0d of trigger 2), hart 2 %0d (%0d), expected 1 of 2",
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
    read_word(RtmMmRecords, v);
    read_word(RtmMmLastStatus, st);
    read_word(RtmMmLastAddr, a);
    read_word(RtmMmLastSyndrome, syn);
    void'(idscp_report::check(
        v == 1 && ((st >> StSrcLsb) & 32'h1F) == word_t'(idscp_pkg::ERR_SRC_RTM) &&
            ((st >> StHartLsb) & 32'h7) == 2 && a == pc && syn[2:0] == KindCsr[2:0],
        name,
        $sformatf(
            "firmware: %0d mismatch records, the last B_STATUS 0x%08h B_ADDR 0x%08h %s",
            v,
            st,
            a,
            $sformatf(
                "B_SYNDROME 0x%08h", syn
            ))
    ));
    void'(idscp_report::check(
        phase_timeouts == 0, name, $sformatf("%0d phases without their event", phase_timeouts)
    ));
  endtask

endclass
