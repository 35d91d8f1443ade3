// idscp_top_rcv_csr_inj_test: the error-injection registers of the checkpoint CSR words (recovery
// unit chapter, State per hart, Error injection, Rollback, EMU events, Escalation; EMU chapter,
// Registers (error injection block); register chapter, Error injection). INJ[7 + 3N + h - 1] of
// compute hart h (N = 4: INJ[19..22], offsets 0x04C..0x058; K = 23) is armed by the control-core
// firmware cc_rcv (a private-segment write, read back) and no error is planted any other way.
// Harts 1..4 run rcv_csr_inj: the CRC32 passes of rcv_csr with one write of the hart's own
// checkpoint CSR word at the start of every pass (hart 1 mstatus, word 0; hart 2 mscratch, 6;
// hart 3 mepc, 3; hart 4 mtval, 5), with the value the CSR holds, then MARK(h) = pass, the CRCs,
// and a read of the seven CSRs compared with the values written.
// 0. Before the harts start, through the AXI subordinate: INJ[19..22] read OKAY with the reset
//    value 0, offset 4 K = 0x05C answers SLVERR with RDATA 0. Without the four registers the
//    steps below are not run (the firmware's store would fault) and the test fails.
// 1. On each hart: at a MARK store (the pass's CSR write and its copy are done) the firmware arms
//    the hart's register with one codeword bit (hart 1 mstatus MIE, data bit 3; hart 2 mscratch
//    check bit 3, codeword bit 35; hart 3 mepc data bit 17; hart 4 mtval data bit 26; bit_b set
//    to another index with two clear) and reads it back armed; the next pass's CSR write (one
//    write of the word between the two MARK stores) and its copy write take the flip: the
//    register reads armed clear with its other fields kept. A ROLLBACK command of the run
//    controller follows within that pass (no write of the word between the MARK store and the
//    rollback record): the rollback record (trigger 4), its corrected event, and a corrected
//    event with syndrome 7 | (word << 3) and the rollback record's checkpoint PC; the program's
//    first read of the CSR after the rollback (before the word's next write) returns the value
//    the program wrote.
// 2. On hart 4: the same with two set (mtval data bits 9 and 28): the rollback record and its
//    event, then the restore escalates: one uncorrected event with syndrome (1 << 9) | (1 << 8) |
//    (5 << 3) and the rollback record's PC, no corrected CSR-word event for it; the seven CSR
//    flops of the hart after the event hold the program's values (the restore wrote no CSR: a
//    write would have put both flipped data bits into mtval); no record and no cycle of
//    rc_status running from the event to the firmware's restart through the context queue (one
//    restart pulse); the hart then runs its program again.
// 3. At the end: INJ[19..22] read through the subordinate as the steps left them (armed clear);
//    each written by the firmware with a value of its own (armed clear) and read back through
//    the firmware and the subordinate, INJ[15..18] (the checkpoint files, never written here)
//    still 0; INJ[19..22] written 0; offset 0x05C SLVERR again.
// Expected values: the chapters' fields, the program's constants (computed here), the retire
// streams against the reference model and Spike through every rollback and the restart, the
// program's own compare (RESULT(h)), each buffer's CRC32 (base test); every rollback record has
// its corrected event, no other recovery or register-file event; the firmware took one
// escalation record and made one restart.
class idscp_top_rcv_csr_inj_test extends idscp_top_rcv_test;

  localparam int unsigned EventWait = 40000;
  // The first MARK store of a hart comes after its table and buffer (about 70,000 cycles after
  // the boot release with four harts running); a pass (REPEAT CRC32s of the buffer) takes about
  // 21,000.
  localparam int unsigned MarkWait = 400000;
  localparam word_t TrigCsrCe = 32'd7;
  localparam int unsigned SynDouble = 8;
  localparam int unsigned SynCsrWord = 9;
  localparam word_t MstatusMpie = 32'h80;
  localparam word_t MstatusMask = 32'h88;
  localparam int unsigned CsrWords = 7;
  // Step 1 (index h; 0 unused): each hart's checkpoint CSR word (the CSR that rcv_csr.c
  // writes in every pass), bit_a (the flipped codeword bit) and bit_b (not flipped: two = 0).
  localparam int unsigned HartWord[5] = '{0, 0, 6, 3, 5};
  localparam int unsigned SeBitA[5] = '{0, 3, 35, 17, 26};
  localparam int unsigned SeBitB[5] = '{0, 7, 20, 38, 0};
  // Step 2 (hart 4, mtval): data bits 9 and 28.
  localparam int unsigned DeHart = 4;
  localparam int unsigned DeBitA = 9;
  localparam int unsigned DeBitB = 28;

  int unsigned cmds[MaxHarts];
  int se_rb[MaxHarts];  // step 1: index of the hart's rollback record in rb_log (-1: none)
  int de_rb = -1;  // step 2
  bit inj_present = 1'b0;
  int unsigned n_checks = 0;
  int unsigned n_failed = 0;

  function new(string name, idscp_top_env env);
    super.new(name, env);
  endfunction

  virtual function void configure();
    super.configure();
    cmp_prog   = "rcv_csr_inj";
    max_cycles = 1200000;
  endfunction

  // ------------------------------------------------------------------ expected values
  // INJ index of hart h's checkpoint CSR words and the block's register count (EMU chapter):
  // 7 fixed arrays, N register files, N logs, N checkpoint files, N checkpoint CSR words.
  function int unsigned inj_index(int unsigned h);
    return 7 + 3 * env.cfg.num_cmp_harts + h - 1;
  endfunction
  function int unsigned inj_count();
    return 7 + 4 * env.cfg.num_cmp_harts;
  endfunction
  function word_t inj_addr(int unsigned k);
    return InjBase + 4 * word_t'(k);
  endfunction

  // INJ value: [0] armed, [1] two, [8:2] bit_a, [15:9] bit_b.
  static function word_t inj_value(bit armed, bit two, int unsigned a, int unsigned b);
    return word_t'(armed) | (word_t'(two) << 1) | (word_t'(a & 32'h7F) << 2) |
        (word_t'(b & 32'h7F) << 9);
  endfunction

  // The value that rcv_csr.c gives checkpoint CSR word w of hart h (word 0: mstatus as the
  // word holds it, MIE and MPIE only).
  static function word_t prog_value(int unsigned h, int unsigned w);
    case (w)
      0: return MstatusMpie;
      1: return (h % 2 == 1) ? 32'h888 : 32'h088;
      2: return 32'h8000_4000 + word_t'(h) * 32'h40;
      3: return 32'h8000_6000 + word_t'(h) * 32'h12;
      4: return 32'h8000_0010 + word_t'(h);
      5: return 32'hA5A5_0000 + word_t'(h) * 32'h1111;
      default: return 32'h5C5C_0000 ^ (word_t'(h) * 32'h0101_0101);
    endcase
  endfunction

  // A CSR read of word w as the program compares it.
  static function bit read_ok(int unsigned h, int unsigned w, word_t v);
    if (w == 0) return (v & MstatusMask) == MstatusMpie;
    return v == prog_value(h, w);
  endfunction

  // One of two strings (a string, not a packed operand of ?:, which pads the shorter).
  static function string pick(bit c, string a, string b);
    if (c) return a;
    return b;
  endfunction

  // One check: a PASS or FAIL line that names it.
  function bit chk(bit cond, string cname, string msg);
    n_checks++;
    if (cond) idscp_report::info(name, $sformatf("PASS check %s: %s", cname, msg));
    else begin
      n_failed++;
      idscp_report::error(name, $sformatf("FAIL check %s: %s", cname, msg));
    end
    return cond;
  endfunction

  // ------------------------------------------------------------------ probes
  // The first MARK store of hart h after cycle c0.
  task wait_mark_after(int unsigned h, longint unsigned c0, output rci_mark_t m, output bit ok);
    int unsigned t = 0;
    ok = 1'b0;
    m.cycle = 0;
    m.value = 0;
    while (!ok && t < MarkWait) begin
      foreach (rci_marks[h][i]) begin
        if (rci_marks[h][i].cycle > c0) begin
          m  = rci_marks[h][i];
          ok = 1'b1;
          break;
        end
      end
      if (!ok) begin
        env.wait_cycles(1);
        t++;
      end
    end
  endtask

  // CSR instructions of hart h on word w that write it (wr = 1) or only read it (wr = 0), in the
  // cycles c0 < cycle <= c1.
  function int unsigned csr_recs(int unsigned h, int unsigned w, bit wr, longint unsigned c0,
                                 longint unsigned c1);
    int unsigned n = 0;
    foreach (rci_csr_recs[h][i]) begin
      rci_csr_rec_t c = rci_csr_recs[h][i];
      if (c.word == w && c.write == wr && c.cycle > c0 && c.cycle <= c1) n++;
    end
    return n;
  endfunction

  // Events of the recovery source of hart h, severity sev, from cycle c0 on; csr_word: only the
  // corrected CSR-word events (syndrome[2:0] = 7).
  function int unsigned events_of(int unsigned h, idscp_pkg::err_sev_e sev, longint unsigned c0,
                                  bit csr_word);
    int unsigned n = 0;
    foreach (rcv_emu_events[i]) begin
      rcv_emu_ev_t e = rcv_emu_events[i];
      if (e.src != idscp_pkg::ERR_SRC_RCV || e.hart != h || e.sev != sev || e.cycle < c0) continue;
      if (csr_word && word_t'(e.syndrome[2:0]) != TrigCsrCe) continue;
      n++;
    end
    return n;
  endfunction

  function rcv_emu_ev_t first_event(int unsigned h, idscp_pkg::err_sev_e sev, longint unsigned c0,
                                    bit csr_word);
    rcv_emu_ev_t none;
    none.cycle = 0;
    none.src = idscp_pkg::ERR_SRC_RCV;
    none.sev = sev;
    none.hart = h;
    none.addr = '0;
    none.syndrome = '0;
    foreach (rcv_emu_events[i]) begin
      rcv_emu_ev_t e = rcv_emu_events[i];
      if (e.src != idscp_pkg::ERR_SRC_RCV || e.hart != h || e.sev != sev || e.cycle < c0) continue;
      if (csr_word && word_t'(e.syndrome[2:0]) != TrigCsrCe) continue;
      return e;
    end
    return none;
  endfunction

  task wait_event(int unsigned h, idscp_pkg::err_sev_e sev, longint unsigned c0, bit csr_word,
                  output rcv_emu_ev_t e, output bit ok);
    int unsigned t = 0;
    while (events_of(
        h, sev, c0, csr_word
    ) == 0 && t < EventWait) begin
      env.wait_cycles(1);
      t++;
    end
    ok = events_of(h, sev, c0, csr_word) != 0;
    e  = first_event(h, sev, c0, csr_word);
  endtask

  // ------------------------------------------------------------------ injection block
  // A read through the AXI subordinate (EXT: the injection registers are RO there).
  task ext_read(word_t a, output word_t v, output idscp_axi_pkg::axi_resp_e resp);
    env.host.read32(a, v, resp);
  endtask

  // INJ[19..22] read OKAY with the values exp (index h), 4 K read SLVERR with RDATA 0; returns
  // whether the four registers answered OKAY.
  task check_block(word_t exp[5], string when, output bit present);
    idscp_axi_pkg::axi_resp_e resp;
    word_t v;
    present = 1'b1;
    for (int unsigned h = 1; h <= RcvHarts; h++) begin
      ext_read(inj_addr(inj_index(h)), v, resp);
      if (resp != idscp_axi_pkg::AXI_RESP_OKAY) present = 1'b0;
      void'(chk(
          resp == idscp_axi_pkg::AXI_RESP_OKAY && v == exp[h],
          "inj_block_csr",
          $sformatf(
              "%s: INJ[%0d] (offset 0x%03h, hart %0d checkpoint CSR words) answered %s %s",
              when,
              inj_index(
                  h
              ),
              4 * inj_index(
                  h
              ),
              h,
              resp.name(),
              $sformatf(
                  "with 0x%08h; expected OKAY with 0x%08h", v, exp[h]
              ))
      ));
    end
    ext_read(inj_addr(inj_count()), v, resp);
    void'(chk(
        resp == idscp_axi_pkg::AXI_RESP_SLVERR && v == 0,
        "inj_block_end",
        $sformatf(
            "%s: offset 0x%03h (4 K, K = %0d) answered %s with 0x%08h; expected SLVERR with 0",
            when,
            4 * inj_count(),
            inj_count(),
            resp.name(),
            v)
    ));
  endtask

  // ------------------------------------------------------------------ steps
  // Arms hart h's register with value v at a MARK store (pass p), waits for the next MARK store
  // (pass p + 1, whose CSR write took the flip), checks the register, then sends the ROLLBACK
  // command; rb is the index of its rollback record in rb_log, rb_cycle its cycle.
  task arm_and_roll_back(int unsigned h, word_t v, output int rb, output longint unsigned rb_cycle,
                         output bit ok);
    int unsigned w = HartWord[h];
    word_t a = inj_addr(inj_index(h));
    word_t rv;
    rci_mark_t m0;
    rci_mark_t m1;
    longint unsigned c_arm;
    int unsigned n_rb;
    int unsigned n_pr;
    int unsigned t = 0;
    rb = -1;
    rb_cycle = 0;
    wait_mark_after(h, rcv_cycle, m0, ok);
    if (!chk(
            ok,
            "mark",
            $sformatf(
                "hart %0d: a MARK store (cycle %0d, pass %0d)", h, m0.cycle, m0.value)
        ))
      return;
    priv_write(a, v);
    priv_read(a, rv);
    c_arm = rcv_cycle;
    void'(chk(
        rv == v,
        "inj_arm",
        $sformatf(
            "hart %0d: INJ[%0d] (0x%08h) reads 0x%08h at cycle %0d after the write of 0x%08h %s",
            h,
            inj_index(
                h
            ),
            a,
            rv,
            c_arm,
            v,
            $sformatf(
                "(after the MARK store of pass %0d at cycle %0d)", m0.value, m0.cycle
            ))
    ));
    wait_mark_after(h, c_arm, m1, ok);
    if (!chk(
            ok,
            "mark",
            $sformatf(
                "hart %0d: the MARK store after the arm (cycle %0d, pass %0d)",
                h,
                m1.cycle,
                m1.value)
        ))
      return;
    void'(chk(
        m1.value == m0.value + 1 && csr_recs(
            h, w, 1'b1, m0.cycle, m1.cycle
        ) == 1,
        "inj_write",
        $sformatf(
            "hart %0d: %0d writes of CSR word %0d between the MARK stores of passes %0d and %0d %s",
            h,
            csr_recs(
                h, w, 1'b1, m0.cycle, m1.cycle
            ),
            w,
            m0.value,
            m1.value,
            "(expected 1, of consecutive passes)")
    ));
    priv_read(a, rv);
    void'(chk(
        rv == (v & ~32'h1),
        "inj_taken",
        $sformatf(
            "hart %0d: INJ[%0d] reads 0x%08h after the CSR write of pass %0d, expected 0x%08h",
            h,
            inj_index(
                h
            ),
            rv,
            m1.value,
            v & ~32'h1)
    ));
    n_rb = env.sb.rb_log[h].size();
    n_pr = rci_rb_cycles[h].size();
    rollback_cmd(word_t'(1) << h);
    cmds[h]++;
    while ((rci_rb_cycles[h].size() == n_pr || env.sb.rb_log[h].size() == n_rb) &&
           t < EventWait) begin
      env.wait_cycles(1);
      t++;
    end
    ok = chk(
        rci_rb_cycles[h].size() == n_pr + 1 && env.sb.rb_log[h].size() == n_rb + 1,
        "rollback_record",
        $sformatf(
            "hart %0d: %0d rollback record(s) after the ROLLBACK command, expected 1",
            h,
            rci_rb_cycles[h].size() - n_pr)
    );
    if (!ok) return;
    rb = n_rb;
    rb_cycle = rci_rb_cycles[h][n_pr];
    void'(chk(
        env.sb.rb_log[h][rb].cause == TrigCommand,
        "rollback_record",
        $sformatf(
            "hart %0d: rollback record at cycle %0d, pc 0x%08h, cause %0d (expected %0d)",
            h,
            rb_cycle,
            env.sb.rb_log[h][rb].pc,
            env.sb.rb_log[h][rb].cause,
            TrigCommand)
    ));
    // The flipped word is still the copy's: no write of it between pass p + 1's MARK store and
    // the rollback record (the pass writes its CSR before the MARK store).
    void'(chk(
        csr_recs(
            h, w, 1'b1, m1.cycle, rb_cycle
        ) == 0,
        "rollback_in_pass",
        $sformatf(
            "hart %0d: %0d writes of CSR word %0d between the MARK store (cycle %0d) and %s",
            h,
            csr_recs(
                h, w, 1'b1, m1.cycle, rb_cycle
            ),
            w,
            m1.cycle,
            $sformatf(
                "the rollback record (cycle %0d), expected 0", rb_cycle
            ))
    ));
  endtask

  // Step 1 on hart h.
  task step_single(int unsigned h);
    int unsigned w = HartWord[h];
    word_t v = inj_value(1'b1, 1'b0, SeBitA[h], SeBitB[h]);
    word_t syn = TrigCsrCe | (word_t'(w) << 3);
    int rb;
    longint unsigned rb_cycle;
    rcv_emu_ev_t e;
    bit ok;
    int unsigned t = 0;
    int rd = -1;
    idscp_report::info(name, $sformatf(
                       "hart %0d: checkpoint CSR word %0d, codeword bit %0d (INJ[%0d] = 0x%08h)",
                       h,
                       w,
                       SeBitA[h],
                       inj_index(
                           h
                       ),
                       v
                       ));
    arm_and_roll_back(h, v, rb, rb_cycle, ok);
    if (!ok) return;
    se_rb[h] = rb;
    wait_event(h, idscp_pkg::SEV_CORRECTED, rb_cycle, 1'b1, e, ok);
    void'(chk(
        ok && word_t'(e.syndrome) == syn && e.addr == env.sb.rb_log[h][rb].pc,
        "csr_ce_event",
        $sformatf(
            "hart %0d: CSR-word event %0s at cycle %0d, addr 0x%08h syndrome 0x%04h; %s",
            h,
            pick(
                ok, "seen", "not seen"
            ),
            e.cycle,
            e.addr,
            e.syndrome,
            $sformatf(
                "expected addr 0x%08h (the rollback record's) syndrome 0x%04h",
                env.sb.rb_log[h][rb].pc,
                syn
            ))
    ));
    // The program's first read of the CSR after the rollback record.
    while (rd < 0 && t < MarkWait) begin
      foreach (rci_csr_recs[h][i]) begin
        if (rci_csr_recs[h][i].cycle > rb_cycle && rci_csr_recs[h][i].word == w) begin
          rd = i;
          break;
        end
      end
      if (rd < 0) begin
        env.wait_cycles(1);
        t++;
      end
    end
    if (!chk(
            rd >= 0,
            "csr_readback",
            $sformatf(
                "hart %0d: a CSR instruction on word %0d after the rollback", h, w)
        ))
      return;
    void'(chk(
        !rci_csr_recs[h][rd].write && read_ok(
            h, w, rci_csr_recs[h][rd].rdata
        ),
        "csr_readback",
        $sformatf(
            "hart %0d: first CSR instruction on word %0d after the rollback (cycle %0d): %s %s%s",
            h,
            w,
            rci_csr_recs[h][rd].cycle,
            pick(
                rci_csr_recs[h][rd].write, "a write, read", "a read of"
            ),
            $sformatf(
                "0x%08h", rci_csr_recs[h][rd].rdata
            ),
            $sformatf(
                "; expected a read of 0x%08h%s",
                prog_value(
                    h, w
                ),
                pick(
                    w == 0, " (mstatus bits 7 and 3)", ""
                )
            ))
    ));
  endtask

  // Step 2 on hart 4: a double-bit injection; the restore escalates.
  task step_double(int unsigned h);
    int unsigned w = HartWord[h];
    word_t v = inj_value(1'b1, 1'b1, DeBitA, DeBitB);
    word_t syn = (word_t'(1) << SynCsrWord) | (word_t'(1) << SynDouble) | (word_t'(w) << 3);
    int rb;
    longint unsigned rb_cycle;
    longint unsigned rs = 0;
    rcv_emu_ev_t e;
    bit ok;
    int unsigned t = 0;
    int unsigned bad = 0;
    int unsigned n_rs = 0;
    int unsigned recs0 = rcv_esc_recs[h];
    int unsigned run0 = rcv_esc_running[h];
    idscp_report::info(name, $sformatf(
                       "hart %0d: CSR word %0d, codeword bits %0d and %0d (INJ[%0d] = %s",
                       h,
                       w,
                       DeBitA,
                       DeBitB,
                       inj_index(
                           h
                       ),
                       $sformatf(
                           "0x%08h)", v
                       )
                       ));
    arm_and_roll_back(h, v, rb, rb_cycle, ok);
    if (!ok) return;
    de_rb = rb;
    wait_event(h, idscp_pkg::SEV_UNCORRECTED, rb_cycle, 1'b0, e, ok);
    void'(chk(
        ok && word_t'(e.syndrome) == syn && e.addr == env.sb.rb_log[h][rb].pc,
        "csr_ue_escalation",
        $sformatf(
            "hart %0d: uncorrected event %0s at cycle %0d, addr 0x%08h syndrome 0x%04h; %s",
            h,
            pick(
                ok, "seen", "not seen"
            ),
            e.cycle,
            e.addr,
            e.syndrome,
            $sformatf(
                "expected addr 0x%08h (the rollback record's) syndrome 0x%04h",
                env.sb.rb_log[h][rb].pc,
                syn
            ))
    ));
    if (!ok) return;
    // The CSR flops a few cycles after the event (the restore's write would come one cycle
    // after the read of checkpoint row 0, before the event).
    env.wait_cycles(4);
    for (int unsigned k = 0; k < CsrWords; k++) begin
      if (rci_flops[h][k] != prog_value(h, k)) begin
        bad++;
        idscp_report::info(name, $sformatf(
                           "hart %0d after the escalation: CSR word %0d 0x%08h, expected 0x%08h",
                           h,
                           k,
                           rci_flops[h][k],
                           prog_value(
                               h, k
                           )
                           ));
      end
    end
    void'(chk(
        bad == 0,
        "csr_not_written",
        $sformatf(
            "hart %0d at cycle %0d, after the escalation: %0d of 7 CSRs differ from %s",
            h,
            rcv_cycle,
            bad,
            $sformatf(
                "the program's values (word %0d 0x%08h, expected 0x%08h)",
                w,
                rci_flops[h][w],
                prog_value(
                    h, w
                )
            ))
    ));
    // The firmware's restart through the context queue.
    while (rs == 0 && t < EventWait) begin
      foreach (rcv_restart_cycles[h][i])
      if (rcv_restart_cycles[h][i] > e.cycle && rs == 0) rs = rcv_restart_cycles[h][i];
      if (rs == 0) begin
        env.wait_cycles(1);
        t++;
      end
    end
    foreach (rcv_restart_cycles[h][i]) if (rcv_restart_cycles[h][i] > e.cycle) n_rs++;
    void'(chk(
        n_rs == 1,
        "esc_restart",
        $sformatf(
            "hart %0d: %0d restart pulse(s) after the escalation at cycle %0d (first at %0d), %s",
            h,
            n_rs,
            e.cycle,
            rs,
            "expected one")
    ));
    void'(chk(
        rcv_esc_recs[h] == recs0 && rcv_esc_running[h] <= run0 + 1,
        "esc_stop",
        $sformatf(
            "hart %0d from the escalation to its restart: %0d records, %0d cycles running %s",
            h,
            rcv_esc_recs[h] - recs0,
            rcv_esc_running[h] - run0,
            "(expected 0 and at most the event's own cycle)")
    ));
  endtask

  virtual task stimulus();
    word_t exp[5];
    word_t v;
    word_t rv;
    bit present;
    idscp_axi_pkg::axi_resp_e resp;
    foreach (cmds[h]) cmds[h] = 0;
    foreach (se_rb[h]) se_rb[h] = -1;
    foreach (exp[h]) exp[h] = 0;
    check_block(exp, "before the start", inj_present);
    start();
    if (!chk(
            inj_present,
            "inj_steps",
            "injection steps run (INJ[19..22] answer OKAY; without them the steps are not run)"
        )) begin
      finish();
      return;
    end
    for (int unsigned h = 1; h <= RcvHarts; h++) step_single(h);
    step_double(DeHart);
    // Step 3.
    for (int unsigned h = 1; h <= RcvHarts; h++)
      exp[h] = (h == DeHart) ? inj_value(1'b0, 1'b1, DeBitA, DeBitB) :
          inj_value(1'b0, 1'b0, SeBitA[h], SeBitB[h]);
    check_block(exp, "after the steps", present);
    for (int unsigned h = 1; h <= RcvHarts; h++) begin
      v = inj_value(1'b0, h[0], 7'h41 + 7'(h), 7'h10 * 7'(h));
      priv_write(inj_addr(inj_index(h)), v);
      priv_read(inj_addr(inj_index(h)), rv);
      ext_read(inj_addr(inj_index(h)), exp[h], resp);
      void'(chk(
          rv == v && resp == idscp_axi_pkg::AXI_RESP_OKAY && exp[h] == v,
          "inj_block_rw",
          $sformatf(
              "INJ[%0d] written 0x%08h by the firmware: reads 0x%08h, through the subordinate %s",
              inj_index(
                  h
              ),
              v,
              rv,
              $sformatf(
                  "0x%08h (%s)", exp[h], resp.name()
              ))
      ));
    end
    for (int unsigned h = 1; h <= RcvHarts; h++) begin
      int unsigned k = 7 + 2 * env.cfg.num_cmp_harts + h - 1;
      ext_read(inj_addr(k), v, resp);
      void'(chk(
          resp == idscp_axi_pkg::AXI_RESP_OKAY && v == 0,
          "inj_block_rw",
          $sformatf(
              "INJ[%0d] (hart %0d checkpoint file, never written) answered %s with 0x%08h %s",
              k,
              h,
              resp.name(),
              v,
              "(expected OKAY with 0)")
      ));
    end
    for (int unsigned h = 1; h <= RcvHarts; h++) begin
      priv_write(inj_addr(inj_index(h)), 0);
      exp[h] = 0;
    end
    check_block(exp, "at the end", present);
    finish();
  endtask

  // ------------------------------------------------------------------ end of the run
  // Every rollback record has its corrected event (trigger code, checkpoint PC), in order; one
  // corrected CSR-word event per hart (step 1), after its step's rollback record; one escalation
  // (step 2); nothing else.
  function void check_events();
    int unsigned k[MaxHarts];
    int unsigned csr_ev[MaxHarts];
    int unsigned esc = 0;
    foreach (k[h]) begin
      k[h] = 0;
      csr_ev[h] = 0;
    end
    foreach (rcv_emu_events[i]) begin
      rcv_emu_ev_t e = rcv_emu_events[i];
      int unsigned h = e.hart;
      if (e.src != idscp_pkg::ERR_SRC_RCV) continue;
      if (h < 1 || h > RcvHarts) begin
        void'(chk(1'b0, "events", $sformatf("recovery event of hart %0d", h)));
        continue;
      end
      if (e.sev == idscp_pkg::SEV_UNCORRECTED) begin
        esc++;
        void'(chk(
            h == DeHart && de_rb >= 0,
            "events",
            $sformatf(
                "escalation event of hart %0d at cycle %0d (step 2: hart %0d)", h, e.cycle, DeHart)
        ));
        continue;
      end
      if (word_t'(e.syndrome[2:0]) == TrigCsrCe) begin
        csr_ev[h]++;
        void'(chk(
            se_rb[h] >= 0 && k[h] == se_rb[h] + 1,
            "events",
            $sformatf(
                "hart %0d: corrected CSR-word event at cycle %0d after %0d rollback event(s) %s",
                h,
                e.cycle,
                k[h],
                $sformatf(
                    "(expected after %0d: step 1's rollback is the hart's record %0d)",
                    se_rb[h] + 1,
                    se_rb[h] + 1
                ))
        ));
        continue;
      end
      if (k[h] >= env.sb.rb_log[h].size()) begin
        void'(chk(
            1'b0,
            "events",
            $sformatf(
                "corrected recovery event of hart %0d at cycle %0d without a record", h, e.cycle)
        ));
        continue;
      end
      if (e.addr != env.sb.rb_log[h][k[h]].pc ||
          word_t'(e.syndrome[2:0]) != env.sb.rb_log[h][k[h]].cause || e.syndrome[15:3] != 0)
        void'(chk(
            1'b0,
            "events",
            $sformatf(
                "hart %0d rollback %0d: event addr 0x%08h syn 0x%0h, record 0x%08h cause %0d",
                h,
                k[h],
                e.addr,
                e.syndrome,
                env.sb.rb_log[h][k[h]].pc,
                env.sb.rb_log[h][k[h]].cause)
        ));
      k[h]++;
    end
    for (int unsigned h = 1; h <= RcvHarts; h++) begin
      void'(chk(
          k[h] == env.sb.rb_log[h].size() && k[h] == cmds[h] && csr_ev[h] == 1,
          "events",
          $sformatf(
              "hart %0d: %0d rollback records, %0d rollback events, %0d CSR-word events %s",
              h,
              env.sb.rb_log[h].size(),
              k[h],
              csr_ev[h],
              $sformatf(
                  "(expected %0d, %0d, 1)", cmds[h], cmds[h]
              ))
      ));
    end
    void'(chk(esc == 1, "events", $sformatf("%0d escalation events, expected 1", esc)));
    void'(chk(
        rcv_count_events(
            idscp_pkg::ERR_SRC_CMP_RF, idscp_pkg::SEV_UNCORRECTED, 0
        ) == 0 && rcv_count_events(
            idscp_pkg::ERR_SRC_CMP_RF, idscp_pkg::SEV_CORRECTED, 0
        ) == 0,
        "events",
        "no register-file parity event"
    ));
  endfunction

  virtual task check_end();
    word_t ue;
    word_t restarts;
    word_t stage;
    if (inj_present) begin
      check_events();
      for (int unsigned h = 1; h <= RcvHarts; h++) begin
        void'(chk(
            rollbacks_of(
                h
            ) == cmds[h] && rollbacks_of(
                h, TrigCommand
            ) == cmds[h],
            "rollbacks",
            $sformatf(
                "hart %0d: %0d rollback records (%0d of trigger 4), expected %0d of trigger 4",
                h,
                rollbacks_of(
                    h
                ),
                rollbacks_of(
                    h, TrigCommand
                ),
                cmds[h])
        ));
      end
      read_word(RcvUeRecords, ue);
      read_word(RcvRestarts, restarts);
      read_word(RcvStage, stage);
      void'(chk(
          ue == 1 && restarts == 1 && stage == (32'h1 << DeHart),
          "firmware_restarts",
          $sformatf(
              "firmware: %0d escalation records, %0d restarts, stage 0x%0h; expected 1, 1, 0x%0h",
              ue,
              restarts,
              stage,
              32'h1 << DeHart)
      ));
      void'(chk(
          rcv_restart_cycles[DeHart].size() == 1,
          "esc_restart",
          $sformatf(
              "hart %0d: %0d restart pulses in the run, expected one",
              DeHart,
              rcv_restart_cycles[DeHart].size())
      ));
    end
    idscp_report::info(name, $sformatf("%0d checks, %0d failed (%s)", n_checks, n_failed, make_cmd
                       ));
  endtask

  virtual task run();
    rci_probe_clear();
    rci_test = this;
    super.run();
    rci_test = null;
  endtask

endclass
