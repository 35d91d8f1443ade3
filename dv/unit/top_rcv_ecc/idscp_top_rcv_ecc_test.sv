// idscp_top_rcv_ecc_test: SECDED of the recovery log and the checkpoint file (recovery unit
// chapter, Rollback: SECDED and Escalation; EMU events; Error injection), with the errors
// planted through the back door and through the recovery unit's error-injection registers
// (EMU chapter, Registers (error injection block): INJ[7 + N + h - 1] the log of hart h,
// INJ[7 + 2N + h - 1] its checkpoint file). Harts 1..4 run rcv_ecc under the firmware cc_rcv,
// each started alone by a RUN write (so that the events of one hart do not meet another's in the
// EMU bank), with checkpointing on and the default interval. Each run of the program sleeps in a
// WFI (W0) after a commit that writes only the checkpoint PC; the test arms the injections (if
// any) and wakes the hart by a ROLLBACK command. The first log write after W0 is the one write
// of x10 before a second WFI (W1), whose commit reads that entry and writes checkpoint word 10,
// then word 0. A path word that the test writes before each run selects 1,500 nops after W0
// (the long path: the firmware has taken the W0 rollback's EMU record before the commit's event
// arrives, so the bank's record shows that event) or none (the commit of W1 is then the first
// checkpoint write after W0, which a checkpoint injection needs); the back-door probes
// (idscp_top_rcv_ecc_probes.svh) may instead flip bits of that log entry before the commit reads
// it. While the hart sleeps in W1 and in a third WFI (W2) the test may flip bits of a checkpoint
// word; a ROLLBACK command then wakes the hart at the checkpoint after the WFI, its restore
// reading every word. The program stores x3..x31 after the wake-ups from W1 and W2 (snapshots),
// so the registers that each restore wrote are checked word by word against the values that
// rcv_ecc.S gives them (computed here), besides the retire stream against the reference model.
// Expected codewords are computed here from the SECDED matrix (TCM chapter's numbering: bits
// 0..31 the data, 32..38 the check bits 0..6; the recovery unit chapter uses it for both RAMs).
// * Hart 1: log entry of x10, data bit 7 (a single-bit error, back door): the commit corrects
//   it: one corrected recovery event (syndrome[2:0] = 5, [7:3] = 10, addr = a checkpoint PC: the
//   one committed, after W1, or the previous one, after W0), the EMU bank's record (source,
//   severity, hart, address, syndrome, read by the firmware's register reads) and its corrected
//   count; checkpoint word 10 holds the right codeword after the commit (back door) and
//   RCV_CKPT_PC the PC after W1; the rollback from W1 restores x10 right (snapshot 1). Then
//   checkpoint word 10, data bit 20, flipped while the hart sleeps in W2: the rollback's restore
//   corrects it: one corrected event (syndrome[2:0] = 6, [7:3] = 10, addr = the rollback
//   record's PC) besides the rollback's own, the count up by two, snapshot 2 right.
// * Hart 2: the same with check bit 3 (codeword bit 35) of the log entry, and word 0 (the
//   checkpoint PC), data bit 3, of the checkpoint file: the hart resumes at the right PC.
// * Hart 3: log entry of x10, data bits 4 and 30 (a double-bit error, back door): the commit
//   escalates: one uncorrected recovery event (syndrome[2:0] = 0, [8] = 1, addr a checkpoint PC
//   as above), no rollback record for it and no corrected SECDED event, no record and no
//   rc_status.running (after the event's cycle) until the firmware's restart, the control core's
//   EMU interrupt pending at or after the event, the bank's record. Its second run: the log
//   injection register armed in W0 with data bit 13: the written log entry is the x10 codeword
//   with bit 13 flipped, the register reads armed clear after the commit with its other fields
//   kept, the commit's corrected log event, record and count as for hart 1, checkpoint word 10
//   the right codeword; snapshots 1 and 2 right.
// * Hart 4: checkpoint word 10, data bits 1 and 22, flipped while the hart sleeps in W2 (back
//   door): the rollback record (trigger 4) and its event, then the restore escalates: one
//   uncorrected event (syndrome[2:0] = 0, [8] = 1, [7:3] = 10, addr = the rollback record's PC),
//   then as for hart 3. Its second run: the log injection with data bits 6 and 25: the commit
//   escalates as for hart 3. Its third run (no nops): the checkpoint injection with data bits 0
//   and 31: word 10 after the commit is the x10 codeword with both flipped and word 0 the right
//   codeword (one write took the flip), the register reads armed clear, then the restore of the
//   wake-up from W1 escalates as in the first run. Its fourth run (no nops): the checkpoint
//   injection with check bit 2 (codeword bit 34): word 10 flipped as above, the rollback from W1
//   corrects it (one corrected checkpoint event, the count up by two) and resumes at the PC after
//   W1; the word keeps the flip (no commit writes it again), so the rollback from W2 corrects it
//   once more (a second corrected event); snapshots 1 and 2 right.
// At the end: every rollback record has its corrected event (trigger 4) and no other corrected
// event, escalation or parity event exists; the firmware took four escalation records and made
// four restarts; the four harts' snapshots, AUX words (x10), verdicts and result words.
// Faults caught: a commit or restore that does not correct a single-bit error (a wrong
// checkpoint word, snapshot or resume PC), a missing, misplaced or wrongly filled corrected
// event or record, a double-bit error not escalated or escalated without its event, stop,
// interrupt or record fields, an escalated hart that retires or runs before its restart, a
// restore that resumes the hart with a register it did not write from the checkpoint, and an
// injection register that flips no bit, the wrong bit or the wrong write, or that is not cleared.
class idscp_top_rcv_ecc_test extends idscp_top_rcv_test;

  localparam word_t RcRun = idscp_regmap_pkg::RunctlBase + idscp_regmap_pkg::RC_RUN;
  // EMU chapter, Record banks: ERR_SRC_RCV is bank 4 in server-main.
  localparam int unsigned RcvBank = 4;
  localparam word_t EmuBank = idscp_regmap_pkg::EmuBase + 32'h40 * RcvBank;
  localparam word_t BStatus = EmuBank + idscp_regmap_pkg::EMU_B_STATUS;
  localparam word_t BAddr = EmuBank + idscp_regmap_pkg::EMU_B_ADDR;
  localparam word_t BSyndrome = EmuBank + idscp_regmap_pkg::EMU_B_SYNDROME;
  localparam word_t BCeCount = EmuBank + idscp_regmap_pkg::EMU_B_CE_COUNT;
  localparam word_t SrcRcv = 32'd17;
  // rcv_ecc.S: register r (3..31 but 10) holds ((EccMul * r) ^ EccXor) mod 2^32, x10 = x8 + x9.
  localparam word_t EccMul = 32'h9E37_79B9;
  localparam word_t EccXor = 32'h5A0F_3C00;
  localparam int unsigned PlantReg = 10;
  localparam word_t StackTop = 32'h0010_0800;  // link_cmp_rcv.ld; hart h: - 256 (h - 1)
  localparam int unsigned KindLog = 5;
  localparam int unsigned KindCkpt = 6;
  localparam int unsigned EventWait = 20000;
  localparam int unsigned StatusPolls = 50;

  word_t run_mask = 0;
  int unsigned esc_recs_seen[MaxHarts];
  int unsigned esc_running_seen[MaxHarts];
  int unsigned n_checks = 0;
  int unsigned n_failed = 0;

  function new(string name, idscp_top_env env);
    super.new(name, env);
  endfunction

  virtual function void configure();
    super.configure();
    cmp_prog   = "rcv_ecc";
    use_spike  = 1'b0;
    check_crc  = 1'b0;
    max_cycles = 1000000;
    foreach (esc_recs_seen[h]) begin
      esc_recs_seen[h] = 0;
      esc_running_seen[h] = 0;
    end
    rcv_ecc_clear();
    rcv_ecc_on = 1'b1;
  endfunction

  // ------------------------------------------------------------------ expected values
  static function word_t reg_value(int unsigned r);
    word_t v;
    if (r == PlantReg) return reg_value(8) + reg_value(9);
    v = EccMul * word_t'(r);
    return v ^ EccXor;
  endfunction

  // (39,32) codeword of d: bits 0..31 the data, check bit j the even parity of the data bits
  // whose parity-check column has bit j (TCM chapter, SECDED and poison).
  static function logic [38:0] codeword(word_t d);
    logic [6:0] c = '0;
    for (int unsigned j = 0; j < 32; j++) if (d[j]) c = c ^ idscp_secded_pkg::HCol[j];
    return {c, d};
  endfunction

  // One check: a PASS or FAIL line that names it (the known-issue format's check name).
  function bit chk(bit cond, string cname, string msg);
    n_checks++;
    if (cond) idscp_report::info(name, $sformatf("PASS check %s: %s", cname, msg));
    else begin
      n_failed++;
      idscp_report::error(name, $sformatf("FAIL check %s: %s", cname, msg));
    end
    return cond;
  endfunction

  // ------------------------------------------------------------------ events
  static function bit is_secded(rcv_emu_ev_t e);
    return e.sev == idscp_pkg::SEV_CORRECTED &&
        (e.syndrome[2:0] == 3'(KindLog) || e.syndrome[2:0] == 3'(KindCkpt));
  endfunction

  // Recovery events of hart h from cycle c0 on: corrected SECDED events of kind k (k = 0: the
  // uncorrected events).
  function int unsigned count_of(int unsigned h, int unsigned k, longint unsigned c0);
    int unsigned n = 0;
    foreach (rcv_emu_events[i]) begin
      rcv_emu_ev_t e = rcv_emu_events[i];
      if (e.src != idscp_pkg::ERR_SRC_RCV || e.hart != h || e.cycle < c0) continue;
      if (k == 0 && e.sev == idscp_pkg::SEV_UNCORRECTED) n++;
      if (k != 0 && is_secded(e) && e.syndrome[2:0] == 3'(k)) n++;
    end
    return n;
  endfunction

  function rcv_emu_ev_t first_of(int unsigned h, int unsigned k, longint unsigned c0);
    rcv_emu_ev_t none;
    none.cycle = 0;
    none.addr = '0;
    none.syndrome = '0;
    none.hart = 0;
    none.src = idscp_pkg::ERR_SRC_RCV;
    none.sev = idscp_pkg::SEV_CORRECTED;
    foreach (rcv_emu_events[i]) begin
      rcv_emu_ev_t e = rcv_emu_events[i];
      if (e.src != idscp_pkg::ERR_SRC_RCV || e.hart != h || e.cycle < c0) continue;
      if (k == 0 && e.sev == idscp_pkg::SEV_UNCORRECTED) return e;
      if (k != 0 && is_secded(e) && e.syndrome[2:0] == 3'(k)) return e;
    end
    return none;
  endfunction

  task wait_event(int unsigned h, int unsigned k, longint unsigned c0, output bit ok);
    int unsigned w = 0;
    while (count_of(
        h, k, c0
    ) == 0 && w < EventWait) begin
      env.wait_cycles(1);
      w++;
    end
    ok = count_of(h, k, c0) != 0;
  endtask

  // The control core's EMU interrupt is a level: pending in cycle c, or raised after it.
  function bit irq_at_or_after(longint unsigned c);
    longint unsigned last_rise = 0;
    longint unsigned last_fall = 0;
    bit rose = 1'b0;
    foreach (rcv_cc_irq_rises[i]) begin
      if (rcv_cc_irq_rises[i] >= c) return 1'b1;
      last_rise = rcv_cc_irq_rises[i];
      rose = 1'b1;
    end
    foreach (rcv_cc_irq_falls[i]) if (rcv_cc_irq_falls[i] <= c) last_fall = rcv_cc_irq_falls[i];
    return rose && last_fall < last_rise;
  endfunction

  // ------------------------------------------------------------------ hart control
  task start_hart(int unsigned h);
    run_mask |= word_t'(1) << h;
    priv_write(RcRun, run_mask);
  endtask

  // Waits for hart h's first marker record after cycle c0 and then the first WFI record after
  // it (W1 when w = 1), or the w-th WFI record after that marker.
  task wait_wfi(int unsigned h, longint unsigned c0, int unsigned w, output rcv_ecc_rec_t rec,
                output bit ok);
    int unsigned t = 0;
    ok = 1'b0;
    rec.cycle = 0;
    rec.pc = '0;
    while (t < EventWait) begin
      longint unsigned m = 0;
      for (int i = 0; i < rcv_ecc_marker_cycles[h].size(); i++) begin
        if (rcv_ecc_marker_cycles[h][i] > c0) begin
          m = rcv_ecc_marker_cycles[h][i];
          break;
        end
      end
      if (m != 0) begin
        int unsigned n = 0;
        for (int i = 0; i < rcv_ecc_wfis[h].size() && !ok; i++) begin
          if (rcv_ecc_wfis[h][i].cycle > m) begin
            n++;
            if (n == w) begin
              rec = rcv_ecc_wfis[h][i];
              ok  = 1'b1;
            end
          end
        end
        if (ok) break;
      end
      env.wait_cycles(1);
      t++;
    end
  endtask

  // RCV_STATUS of hart h until the unit runs with no commit, no log entry and no held store in
  // use (the commit of the WFI's commit point has ended and its stores are released).
  task settle(int unsigned h, output word_t st);
    for (int unsigned i = 0; i < StatusPolls; i++) begin
      read_rcv_status(h, st);
      if (st[1:0] == 2'd0 && st[23:16] == 8'd0 && st[28:24] == 5'd0) break;
    end
    void'(chk(
        st[1:0] == 2'd0 && st[23:16] == 8'd0 && st[28:24] == 5'd0,
        "settle",
        $sformatf(
            "hart %0d asleep in its WFI: RCV_STATUS 0x%08h (state 0, no log entry or held %s",
            h,
            st,
            "store in use expected)")
    ));
  endtask

  // ROLLBACK command to hart h sleeping in a WFI: one rollback record of trigger 4 at the PC
  // after the WFI (the checkpoint of the WFI's commit point).
  task wake(int unsigned h, word_t ckpt_pc, string what, output longint unsigned rb_cycle);
    int unsigned n = env.sb.rb_log[h].size();
    int unsigned w = 0;
    rb_cycle = rcv_cycle;
    rollback_cmd(word_t'(1) << h);
    while (env.sb.rb_log[h].size() == n && w < EventWait) begin
      env.wait_cycles(1);
      w++;
    end
    if (!chk(
            env.sb.rb_log[h].size() == n + 1,
            "wake_rollback",
            $sformatf(
                "hart %0d %s: %0d rollback record(s) after the ROLLBACK command, expected 1",
                h,
                what,
                env.sb.rb_log[h].size() - n)
        ))
      return;
    void'(chk(
        env.sb.rb_log[h][n].pc == ckpt_pc && env.sb.rb_log[h][n].cause == TrigCommand,
        "wake_rollback",
        $sformatf(
            "hart %0d %s: rollback record pc 0x%08h cause %0d, expected 0x%08h cause %0d",
            h,
            what,
            env.sb.rb_log[h][n].pc,
            env.sb.rb_log[h][n].cause,
            ckpt_pc,
            TrigCommand)
    ));
  endtask

  task read_bank(output word_t st, output word_t a, output word_t syn, output word_t cnt);
    priv_read(BStatus, st);
    priv_read(BAddr, a);
    priv_read(BSyndrome, syn);
    priv_read(BCeCount, cnt);
  endtask

  // The bank's record holds event e (its valid bit may already be cleared by the firmware,
  // which leaves the fields readable: EMU chapter, Intake rule).
  task check_record(int unsigned h, rcv_emu_ev_t e, string what);
    word_t st;
    word_t a;
    word_t syn;
    word_t cnt;
    read_bank(st, a, syn, cnt);
    void'(chk(
        st[7:3] == SrcRcv[4:0] && st[2:1] == 2'(e.sev) && st[10:8] == 3'(h) &&
                  a == e.addr && syn[15:0] == e.syndrome,
        "bank_record",
        $sformatf(
            "hart %0d %s: bank %0d B_STATUS 0x%08h (source %0d severity %0d hart %0d) %s",
            h,
            what,
            RcvBank,
            st,
            st[7:3],
            st[2:1],
            st[10:8],
            $sformatf(
                "B_ADDR 0x%08h B_SYNDROME 0x%04h; expected source %0d severity %0d %s",
                a,
                syn[15:0],
                SrcRcv,
                e.sev,
                $sformatf(
                    "hart %0d addr 0x%08h syndrome 0x%04h", h, e.addr, e.syndrome
                )
            ))
    ));
  endtask

  // Codeword of checkpoint word k of hart h (back door).
  function logic [38:0] ckpt_word(int unsigned h, int unsigned k);
    mbist_row_t v = mbist_get(RcvEccCkptArr + 2 * (h - 1), k);
    return v[38:0];
  endfunction

  // Flips the bits of mask in checkpoint word k of hart h, which must hold the codeword of d.
  function void flip_ckpt(int unsigned h, int unsigned k, word_t d, logic [38:0] mask);
    mbist_row_t v = mbist_get(RcvEccCkptArr + 2 * (h - 1), k);
    void'(chk(
        v[38:0] == codeword(
            d
        ),
        "ckpt_before_plant",
        $sformatf(
            "hart %0d checkpoint word %0d 0x%010h before the plant, expected 0x%010h (0x%08h)",
            h,
            k,
            v[38:0],
            codeword(
                d
            ),
            d)
    ));
    v[38:0] = v[38:0] ^ mask;
    mbist_put(RcvEccCkptArr + 2 * (h - 1), k, v);
    idscp_report::info(name, $sformatf(
                       "cycle %0d: hart %0d checkpoint word %0d flipped to 0x%010h (mask 0x%010h)",
                       rcv_cycle,
                       h,
                       k,
                       ckpt_word(
                           h, k
                       ),
                       mask
                       ));
  endfunction

  // ------------------------------------------------------------------ injection registers
  // INJ[k] of the hart's log (kind 0) or checkpoint file (kind 1): EMU chapter, Registers (error
  // injection block): 7 fixed arrays, N register files, then the N logs and the N checkpoint
  // files (server-main: N = 4).
  static function int unsigned inj_index(int unsigned h, bit ckpt);
    return 7 + RcvHarts * (ckpt ? 2 : 1) + h - 1;
  endfunction

  // INJ value that flips the one or two codeword bits of mask: [0] armed, [1] two, [8:2] bit_a
  // (the lower bit), [15:9] bit_b.
  static function word_t inj_value(logic [38:0] mask);
    word_t v = 32'h1;
    int unsigned n = 0;
    for (int unsigned i = 0; i < 39; i++) begin
      if (!mask[i]) continue;
      if (n == 0) v |= word_t'(i) << 2;
      else v |= 32'h2 | (word_t'(i) << 9);
      n++;
    end
    return v;
  endfunction

  // Arms INJ[k] from the control core (a firmware write) and reads it back.
  task arm_inj(int unsigned h, bit ckpt, logic [38:0] mask);
    word_t v;
    word_t a = InjBase + 4 * inj_index(h, ckpt);
    priv_write(a, inj_value(mask));
    priv_read(a, v);
    void'(chk(
        v == inj_value(
            mask
        ),
        "inj_arm",
        $sformatf(
            "hart %0d %s injection INJ[%0d] (0x%08h) reads 0x%08h after the write of 0x%08h",
            h,
            ckpt ? "checkpoint" : "log",
            inj_index(
                h, ckpt
            ),
            a,
            v,
            inj_value(
                mask
            ))
    ));
  endtask

  // INJ[k] after the array's write took the flip: armed clear, the other fields kept.
  task check_inj_taken(int unsigned h, bit ckpt, logic [38:0] mask);
    word_t v;
    priv_read(InjBase + 4 * inj_index(h, ckpt), v);
    void'(chk(
        v == (inj_value(
            mask
        ) & ~32'h1),
        "inj_taken",
        $sformatf(
            "hart %0d %s injection INJ[%0d] reads 0x%08h after the commit, expected 0x%08h",
            h,
            ckpt ? "checkpoint" : "log",
            inj_index(
                h, ckpt
            ),
            v,
            inj_value(
                mask
            ) & ~32'h1)
    ));
  endtask

  // ------------------------------------------------------------------ phases
  // The path word of hart h's next run (rcv_ecc.S, at sp - 8): 1,500 nops after W0 (long), so
  // that the firmware has taken the W0 rollback's record before the commit's event, or none, so
  // that the commit of W1 is the first checkpoint write after W0.
  task set_path(int unsigned h, bit long_path);
    mbox_write(StackTop - 32'h100 * word_t'(h - 1) - 8, word_t'(long_path));
  endtask

  // The first WFI record of hart h after cycle c0 in the program (W0 of the run that starts at
  // c0); a restarted hart first waits in a WFI of the driver's restore routine (rcv_test.h:
  // RCV_RESTORE_PC 0x8000_F000 on) for its context.
  task wait_first_wfi(int unsigned h, longint unsigned c0, output rcv_ecc_rec_t rec, output bit ok);
    int unsigned t = 0;
    ok = 1'b0;
    rec.cycle = 0;
    rec.pc = '0;
    while (!ok && t < EventWait) begin
      for (int i = 0; i < rcv_ecc_wfis[h].size(); i++) begin
        if (rcv_ecc_wfis[h][i].cycle > c0 && rcv_ecc_wfis[h][i].pc < RcvRestorePc) begin
          rec = rcv_ecc_wfis[h][i];
          ok  = 1'b1;
          break;
        end
      end
      if (!ok) begin
        env.wait_cycles(1);
        t++;
      end
    end
  endtask

  // W0 of the run of hart h that starts at c0: the hart asleep with W0 committed (the path word
  // of the next run is written then), the injections of the masks that are not zero armed, then
  // the ROLLBACK command that wakes it.
  task wake_w0(int unsigned h, longint unsigned c0, logic [38:0] log_mask, logic [38:0] ck_mask,
               bit next_long, output rcv_ecc_rec_t w0, output bit ok);
    longint unsigned rb_cycle;
    word_t st;
    wait_first_wfi(h, c0, w0, ok);
    void'(chk(
        ok,
        "reach_wfi",
        $sformatf(
            "hart %0d: W0 retired at cycle %0d, pc 0x%08h", h, w0.cycle, w0.pc)
    ));
    if (!ok) return;
    set_path(h, next_long);
    settle(h, st);
    if (log_mask != '0) arm_inj(h, 1'b0, log_mask);
    if (ck_mask != '0) arm_inj(h, 1'b1, ck_mask);
    wake(h, w0.pc + 4, "W0", rb_cycle);
  endtask

  // The one log write of x10 after the last marker of hart h (probes): the entry holds x10 with
  // the bits of mask flipped.
  function void check_log_write(int unsigned h, logic [38:0] mask, int unsigned n0);
    rcv_ecc_plant_t w;
    logic [43:0] expected = {5'(PlantReg), codeword(reg_value(PlantReg)) ^ mask};
    if (!chk(
            rcv_ecc_log_writes[h].size() == n0 + 1,
            "inj_log_write",
            $sformatf(
                "hart %0d: %0d log write(s) of x%0d after the marker, expected 1",
                h,
                rcv_ecc_log_writes[h].size() - n0,
                PlantReg)
        ))
      return;
    w = rcv_ecc_log_writes[h][n0];
    void'(chk(
        w.word_new == expected,
        "inj_log_write",
        $sformatf(
            "hart %0d: log entry %0d written 0x%011h at cycle %0d, expected 0x%011h (mask 0x%010h)",
            h,
            w.entry,
            w.word_new,
            w.cycle,
            expected,
            mask)
    ));
  endfunction

  // The commit of W1 has written checkpoint words 10 (x10 with the bits of mask flipped) and 0
  // (the PC after W1, no flip).
  function void check_ckpt_after_commit(int unsigned h, rcv_ecc_rec_t w1, logic [38:0] mask);
    void'(chk(
        ckpt_word(
            h, PlantReg
        ) == (codeword(
            reg_value(PlantReg)
        ) ^ mask),
        "ckpt_after_commit",
        $sformatf(
            "hart %0d: checkpoint word %0d 0x%010h, expected 0x%010h (x%0d = 0x%08h, mask 0x%010h)",
            h,
            PlantReg,
            ckpt_word(
                h, PlantReg
            ),
            codeword(
                reg_value(PlantReg)
            ) ^ mask,
            PlantReg,
            reg_value(
                PlantReg
            ),
            mask)
    ));
    void'(chk(
        ckpt_word(
            h, 0
        ) == codeword(
            w1.pc + 4
        ),
        "ckpt_after_commit",
        $sformatf(
            "hart %0d: checkpoint word 0 0x%010h, expected 0x%010h (PC 0x%08h after W1)",
            h,
            ckpt_word(
                h, 0
            ),
            codeword(
                w1.pc + 4
            ),
            w1.pc + 4)
    ));
  endfunction

  // PC of hart h's first marker record after cycle c0 (0 if none).
  function word_t marker_pc(int unsigned h, longint unsigned c0);
    for (int i = 0; i < rcv_ecc_marker_cycles[h].size(); i++)
    if (rcv_ecc_marker_cycles[h][i] > c0) return rcv_ecc_marker_pcs[h][i];
    return '0;
  endfunction

  // The checkpoint PC of a commit's event of the x10 entry: the commit point being committed or
  // the one before it, which the chapter does not tell apart: after W0, an interval commit point
  // of the long path, a point after the x10 write or the nops behind it, or after W1 (the marker
  // mk, the x10 write, three nops and W1 at mk + 20).
  static function bit ckpt_pc_ok(word_t a, rcv_ecc_rec_t w0, word_t mk);
    return a >= w0.pc + 4 && a <= mk + 24 && a[0] == 1'b0 && mk != '0;
  endfunction

  // The corrected log event of the commit that reads the x10 entry (from cycle c0 on): one, with
  // the register number and a checkpoint PC, no other SECDED or uncorrected event; the bank's
  // record.
  task check_log_ce(int unsigned h, longint unsigned c0, rcv_ecc_rec_t w0, rcv_ecc_rec_t w1);
    rcv_emu_ev_t e;
    bit ok;
    wait_event(h, KindLog, c0, ok);
    e = first_of(h, KindLog, c0);
    void'(chk(
        ok && count_of(
            h, KindLog, c0
        ) == 1 && count_of(
            h, 0, c0
        ) == 0 && count_of(
            h, KindCkpt, c0
        ) == 0,
        "log_ce_event",
        $sformatf(
            "hart %0d: %0d corrected log event(s), %0d checkpoint, %0d uncorrected; %s",
            h,
            count_of(
                h, KindLog, c0
            ),
            count_of(
                h, KindCkpt, c0
            ),
            count_of(
                h, 0, c0
            ),
            "expected 1, 0, 0")
    ));
    if (!ok) return;
    void'(chk(
        e.syndrome[7:3] == 5'(PlantReg) && e.syndrome[8] == 1'b0 && ckpt_pc_ok(
            e.addr, w0, marker_pc(h, c0)
        ),
        "log_ce_event",
        $sformatf(
            "hart %0d: event cycle %0d addr 0x%08h syndrome 0x%04h; expected syndrome 0x%04h, %s",
            h,
            e.cycle,
            e.addr,
            e.syndrome,
            16'(KindLog | (PlantReg << 3)),
            $sformatf(
                "a checkpoint PC from 0x%08h (after W0) to 0x%08h (after W1)%s",
                w0.pc + 4,
                w1.pc + 4,
                (e.addr == w1.pc + 4) ? ": after W1" : ((e.addr == w0.pc + 4) ? ": after W0" : "")
            ))
    ));
    check_record(h, e, "corrected log entry");
  endtask

  // The corrected checkpoint event of the restore of the wake-up from cycle c1 (word k, rollback
  // record at pc), the count up by two from cnt0 (the rollback and the corrected word), the first
  // record after the rollback at pc.
  task check_ckpt_ce(int unsigned h, longint unsigned c1, int unsigned k, word_t pc, word_t cnt0,
                     int unsigned n_rb);
    rcv_emu_ev_t e;
    word_t cnt;
    bit ok;
    wait_event(h, KindCkpt, c1, ok);
    e = first_of(h, KindCkpt, c1);
    void'(chk(
        ok && count_of(
            h, KindCkpt, c1
        ) == 1 && count_of(
            h, KindLog, c1
        ) == 0 && count_of(
            h, 0, c1
        ) == 0,
        "ckpt_ce_event",
        $sformatf(
            "hart %0d: %0d corrected checkpoint event(s), %0d log, %0d uncorrected; %s",
            h,
            count_of(
                h, KindCkpt, c1
            ),
            count_of(
                h, KindLog, c1
            ),
            count_of(
                h, 0, c1
            ),
            "expected 1, 0, 0")
    ));
    if (ok) begin
      void'(chk(
          e.syndrome[7:3] == 5'(k) && e.syndrome[8] == 1'b0 && e.addr == pc,
          "ckpt_ce_event",
          $sformatf(
              "hart %0d: event cycle %0d addr 0x%08h syndrome 0x%04h; expected %s",
              h,
              e.cycle,
              e.addr,
              e.syndrome,
              $sformatf(
                  "addr 0x%08h (the rollback record's) syndrome 0x%04h",
                  pc,
                  16'(KindCkpt | (k << 3))
              ))
      ));
    end
    env.wait_cycles(200);
    priv_read(BCeCount, cnt);
    void'(chk(
        cnt == cnt0 + 2,
        "ce_count",
        $sformatf(
            "hart %0d: bank %0d corrected count %0d after the restore, expected %0d %s",
            h,
            RcvBank,
            cnt,
            cnt0 + 2,
            "(the rollback and the corrected word)")
    ));
    void'(chk(
        rcv_ecc_after_rb[h].size() > n_rb && rcv_ecc_after_rb[h][n_rb].pc == pc,
        "ckpt_resume",
        $sformatf(
            "hart %0d: first record after the rollback at pc 0x%08h, expected 0x%08h",
            h,
            (rcv_ecc_after_rb[h].size() > n_rb) ? rcv_ecc_after_rb[h][n_rb].pc : 32'h0,
            pc)
    ));
  endtask

  // Hart h: a single-bit error in the log entry of x10 (mask, back door), then one in checkpoint
  // word k (back door, while the hart sleeps in W2).
  task phase_single(int unsigned h, logic [38:0] log_mask, int unsigned k, logic [38:0] ck_mask);
    longint unsigned c0;
    longint unsigned c1;
    longint unsigned rb_cycle;
    rcv_ecc_rec_t w0;
    rcv_ecc_rec_t w1;
    rcv_ecc_rec_t w2;
    word_t st;
    word_t a;
    word_t syn;
    word_t cnt0;
    word_t cnt;
    word_t ckpt_pc;
    bit ok;
    int unsigned n_rb;
    int unsigned n_plants;
    idscp_report::info(name, $sformatf(
                       "hart %0d: single-bit log error (mask 0x%010h), then checkpoint word %0d %s",
                       h,
                       log_mask,
                       k,
                       $sformatf(
                           "(mask 0x%010h)", ck_mask
                       )
                       ));
    read_bank(st, a, syn, cnt0);
    n_rb = env.sb.rb_log[h].size();
    n_plants = rcv_ecc_log_plants[h].size();
    c0 = rcv_cycle;
    rcv_ecc_log_mask[h] = log_mask;
    set_path(h, 1'b1);
    start_hart(h);
    wake_w0(h, c0, '0, '0, 1'b1, w0, ok);
    if (!ok) return;
    wait_wfi(h, c0, 1, w1, ok);
    void'(chk(
        ok,
        "reach_wfi",
        $sformatf(
            "hart %0d: W1 retired at cycle %0d, pc 0x%08h", h, w1.cycle, w1.pc)
    ));
    if (!ok) return;
    void'(chk(
        rcv_ecc_log_plants[h].size() == n_plants + 1 &&
            rcv_ecc_log_plants[h][n_plants].word_old[43:39] == 5'(PlantReg),
        "log_plant",
        $sformatf(
            "hart %0d: %0d log plant(s) in the entry of x%0d (mask 0x%010h)",
            h,
            rcv_ecc_log_plants[h].size() - n_plants,
            PlantReg,
            log_mask)
    ));
    settle(h, st);
    // The commit's corrected event.
    check_log_ce(h, c0, w0, w1);
    void'(chk(
        env.sb.rb_log[h].size() == n_rb + 1,
        "log_ce_event",
        $sformatf(
            "hart %0d: %0d rollback records before the ROLLBACK command of W1, expected 1 (W0)",
            h,
            env.sb.rb_log[h].size() - n_rb)
    ));
    priv_read(BCeCount, cnt);
    void'(chk(
        cnt == cnt0 + 2,
        "ce_count",
        $sformatf(
            "hart %0d: bank %0d corrected count %0d after the commit, expected %0d %s",
            h,
            RcvBank,
            cnt,
            cnt0 + 2,
            "(the rollback of W0 and the corrected entry)")
    ));
    // The checkpoint after the commit.
    check_ckpt_after_commit(h, w1, '0);
    priv_read(RcvCkptPc + RcvHartStride * (h - 1), ckpt_pc);
    void'(chk(
        ckpt_pc == w1.pc + 4,
        "ckpt_after_commit",
        $sformatf(
            "hart %0d: RCV_CKPT_PC 0x%08h, expected 0x%08h (after W1)", h, ckpt_pc, w1.pc + 4)
    ));
    // Wake-up from W1: the restore writes the corrected x10 (snapshot 1, checked at the end).
    wake(h, w1.pc + 4, "W1", rb_cycle);
    wait_wfi(h, c0, 2, w2, ok);
    void'(chk(
        ok,
        "reach_wfi",
        $sformatf(
            "hart %0d: W2 retired at cycle %0d, pc 0x%08h", h, w2.cycle, w2.pc)
    ));
    if (!ok) return;
    settle(h, st);
    // A single-bit error in checkpoint word k, read by the restore of the wake-up from W2.
    priv_read(BCeCount, cnt0);
    flip_ckpt(h, k, (k == 0) ? w2.pc + 4 : reg_value(k), ck_mask);
    n_rb = rcv_ecc_after_rb[h].size();
    wake(h, w2.pc + 4, "W2", c1);
    check_ckpt_ce(h, c1, k, w2.pc + 4, cnt0, n_rb);
  endtask

  // A run of hart h from cycle c0 (its start or restart) with a single-bit error planted by an
  // injection register armed in W0: the log (log_mask; the long path) or the checkpoint file
  // (ck_mask; the path without nops), the other mask 0.
  task run_inj_single(int unsigned h, longint unsigned c0, logic [38:0] log_mask,
                      logic [38:0] ck_mask, bit next_long);
    longint unsigned c1;
    longint unsigned rb_cycle;
    rcv_ecc_rec_t w0;
    rcv_ecc_rec_t w1;
    rcv_ecc_rec_t w2;
    word_t st;
    word_t a;
    word_t syn;
    word_t cnt0;
    word_t cnt;
    word_t ckpt_pc;
    bit ok;
    int unsigned n_rb;
    int unsigned n_wr;
    idscp_report::info(name, $sformatf(
                       "hart %0d: injection registers, log mask 0x%010h, checkpoint mask 0x%010h",
                       h,
                       log_mask,
                       ck_mask
                       ));
    read_bank(st, a, syn, cnt0);
    n_rb = env.sb.rb_log[h].size();
    n_wr = rcv_ecc_log_writes[h].size();
    wake_w0(h, c0, log_mask, ck_mask, next_long, w0, ok);
    if (!ok) return;
    wait_wfi(h, c0, 1, w1, ok);
    void'(chk(
        ok,
        "reach_wfi",
        $sformatf(
            "hart %0d: W1 retired at cycle %0d, pc 0x%08h", h, w1.cycle, w1.pc)
    ));
    if (!ok) return;
    check_log_write(h, log_mask, n_wr);
    settle(h, st);
    if (log_mask != '0) begin
      check_log_ce(h, c0, w0, w1);
      check_inj_taken(h, 1'b0, log_mask);
    end else begin
      void'(chk(
          count_of(
              h, KindLog, c0
          ) == 0 && count_of(
              h, KindCkpt, c0
          ) == 0 && count_of(
              h, 0, c0
          ) == 0,
          "log_ce_event",
          $sformatf(
              "hart %0d: %0d corrected log, %0d checkpoint, %0d uncorrected event(s) %s",
              h,
              count_of(
                  h, KindLog, c0
              ),
              count_of(
                  h, KindCkpt, c0
              ),
              count_of(
                  h, 0, c0
              ),
              "after the commit of W1 without a log error; expected none")
      ));
    end
    void'(chk(
        env.sb.rb_log[h].size() == n_rb + 1,
        "log_ce_event",
        $sformatf(
            "hart %0d: %0d rollback records before the ROLLBACK command of W1, expected 1 (W0)",
            h,
            env.sb.rb_log[h].size() - n_rb)
    ));
    priv_read(BCeCount, cnt);
    void'(chk(
        cnt == cnt0 + ((log_mask != '0) ? 2 : 1),
        "ce_count",
        $sformatf(
            "hart %0d: bank %0d corrected count %0d after the commit, expected %0d %s",
            h,
            RcvBank,
            cnt,
            cnt0 + ((log_mask != '0) ? 2 : 1),
            "(the rollback of W0 and a corrected entry)")
    ));
    if (ck_mask != '0) check_inj_taken(h, 1'b1, ck_mask);
    check_ckpt_after_commit(h, w1, ck_mask);
    priv_read(RcvCkptPc + RcvHartStride * (h - 1), ckpt_pc);
    void'(chk(
        ckpt_pc == w1.pc + 4,
        "ckpt_after_commit",
        $sformatf(
            "hart %0d: RCV_CKPT_PC 0x%08h, expected 0x%08h (after W1)", h, ckpt_pc, w1.pc + 4)
    ));
    // Wake-up from W1: the restore corrects word 10 (snapshot 1, checked at the end).
    n_rb = rcv_ecc_after_rb[h].size();
    wake(h, w1.pc + 4, "W1", c1);
    if (ck_mask != '0) check_ckpt_ce(h, c1, PlantReg, w1.pc + 4, cnt, n_rb);
    wait_wfi(h, c0, 2, w2, ok);
    void'(chk(
        ok,
        "reach_wfi",
        $sformatf(
            "hart %0d: W2 retired at cycle %0d, pc 0x%08h", h, w2.cycle, w2.pc)
    ));
    if (!ok) return;
    settle(h, st);
    if (ck_mask == '0) begin
      wake(h, w2.pc + 4, "W2", rb_cycle);
      return;
    end
    // The restore corrects the register it writes, not the stored word, and the commit of W2
    // writes only word 0: the restore of the wake-up from W2 finds the flip in word 10 again.
    priv_read(BCeCount, cnt);
    n_rb = rcv_ecc_after_rb[h].size();
    wake(h, w2.pc + 4, "W2", c1);
    check_ckpt_ce(h, c1, PlantReg, w2.pc + 4, cnt, n_rb);
  endtask

  // The stop after an escalation of hart h (event e): no record and no running cycle until the
  // firmware's restart, the EMU interrupt, the restart (returned in rs), the bank's record (read
  // before the rerun's rollbacks replace it).
  task after_escalation(int unsigned h, rcv_emu_ev_t e, string what, output longint unsigned rs,
                        output bit ok);
    int unsigned w = 0;
    int unsigned n = 0;
    longint unsigned c = e.cycle;
    rs = 0;
    while (w < EventWait) begin
      for (int i = 0; i < rcv_restart_cycles[h].size(); i++)
      if (rcv_restart_cycles[h][i] > c && rs == 0) rs = rcv_restart_cycles[h][i];
      if (rs != 0) break;
      env.wait_cycles(1);
      w++;
    end
    for (int i = 0; i < rcv_restart_cycles[h].size(); i++) if (rcv_restart_cycles[h][i] > c) n++;
    ok = chk(
        n == 1,
        "esc_restart",
        $sformatf(
            "hart %0d: %0d restart pulse(s) after the escalation at cycle %0d, the first at %0d%s",
            h,
            n,
            c,
            rs,
            ", expected one")
    );
    void'(chk(
        rcv_esc_recs[h] == esc_recs_seen[h] && rcv_esc_running[h] <= esc_running_seen[h] + 1,
        "esc_stop",
        $sformatf(
            "hart %0d from the escalation to its restart: %0d records, %0d cycles running %s",
            h,
            rcv_esc_recs[h] - esc_recs_seen[h],
            rcv_esc_running[h] - esc_running_seen[h],
            "(expected 0 and at most the event's own cycle)")
    ));
    esc_recs_seen[h] = rcv_esc_recs[h];
    esc_running_seen[h] = rcv_esc_running[h];
    void'(chk(
        irq_at_or_after(
            c
        ),
        "esc_irq",
        $sformatf(
            "hart %0d: the control core's EMU interrupt pending at or after cycle %0d", h, c)
    ));
    check_record(h, e, what);
  endtask

  // A run of hart h from cycle c0 with a double-bit error in the log entry of x10 (back door, or
  // the log's injection register armed in W0): the commit that reads the entry (an interval
  // commit point on the long path, or that of W1) escalates; rs is the restart.
  task run_log_double(int unsigned h, longint unsigned c0, logic [38:0] mask, bit inj,
                      bit next_long, output longint unsigned rs, output bit ok);
    rcv_ecc_rec_t w0;
    rcv_emu_ev_t e;
    word_t mk;
    int unsigned n_rb;
    int unsigned n_plants;
    int unsigned n_wr;
    rs = 0;
    idscp_report::info(name, $sformatf(
                       "hart %0d: double-bit log error (mask 0x%010h, %s)",
                       h,
                       mask,
                       inj ? "injection register" : "back door"
                       ));
    n_plants = rcv_ecc_log_plants[h].size();
    n_wr = rcv_ecc_log_writes[h].size();
    if (!inj) rcv_ecc_log_mask[h] = mask;
    wake_w0(h, c0, inj ? mask : '0, '0, next_long, w0, ok);
    if (!ok) return;
    n_rb = env.sb.rb_log[h].size();
    wait_event(h, 0, c0, ok);
    e = first_of(h, 0, c0);
    void'(chk(
        ok && count_of(
            h, 0, c0
        ) == 1 && count_of(
            h, KindLog, c0
        ) == 0 && count_of(
            h, KindCkpt, c0
        ) == 0 && env.sb.rb_log[h].size() == n_rb,
        "log_ue_escalation",
        $sformatf(
            "hart %0d: %0d uncorrected event(s), %0d corrected SECDED, %0d rollback records %s",
            h,
            count_of(
                h, 0, c0
            ),
            count_of(
                h, KindLog, c0
            ) + count_of(
                h, KindCkpt, c0
            ),
            env.sb.rb_log[h].size() - n_rb,
            "after W0's; expected 1, 0, 0")
    ));
    if (!ok) return;
    mk = marker_pc(h, c0);
    if (inj) begin
      check_log_write(h, mask, n_wr);
      check_inj_taken(h, 1'b0, mask);
    end else begin
      void'(chk(
          rcv_ecc_log_plants[h].size() == n_plants + 1 &&
              rcv_ecc_log_plants[h][n_plants].word_old[43:39] == 5'(PlantReg),
          "log_plant",
          $sformatf(
              "hart %0d: %0d log plant(s) in the entry of x%0d (mask 0x%010h)",
              h,
              rcv_ecc_log_plants[h].size() - n_plants,
              PlantReg,
              mask)
      ));
    end
    void'(chk(
        e.syndrome[2:0] == 3'd0 && e.syndrome[8] == 1'b1 && ckpt_pc_ok(
            e.addr, w0, mk
        ),
        "log_ue_escalation",
        $sformatf(
            "hart %0d: escalation cycle %0d addr 0x%08h syndrome 0x%04h; %s",
            h,
            e.cycle,
            e.addr,
            e.syndrome,
            $sformatf(
                "expected syndrome [2:0] = 0, [8] = 1, a checkpoint PC from 0x%08h to 0x%08h",
                w0.pc + 4,
                mk + 24
            ))
    ));
    after_escalation(h, e, "log escalation", rs, ok);
  endtask

  // A run of hart h from cycle c0 with a double-bit error in checkpoint word k: flipped through
  // the back door while the hart sleeps in W2 and read by the restore of the wake-up from W2, or
  // (inj, k = 10) written by the commit of W1 with the checkpoint file's injection register armed
  // in W0 and read by the restore of the wake-up from W1. The restore escalates; rs is the
  // restart.
  task run_ckpt_double(int unsigned h, longint unsigned c0, int unsigned k, logic [38:0] mask,
                       bit inj, bit next_long, output longint unsigned rs, output bit ok);
    longint unsigned c1;
    rcv_ecc_rec_t w0;
    rcv_ecc_rec_t w1;
    rcv_ecc_rec_t w2;
    rcv_emu_ev_t e;
    word_t st;
    word_t pc;
    rs = 0;
    idscp_report::info(name, $sformatf(
                       "hart %0d: double-bit error in checkpoint word %0d (mask 0x%010h, %s)",
                       h,
                       k,
                       mask,
                       inj ? "injection register" : "back door"
                       ));
    wake_w0(h, c0, '0, inj ? mask : '0, next_long, w0, ok);
    if (!ok) return;
    wait_wfi(h, c0, 1, w1, ok);
    void'(chk(
        ok,
        "reach_wfi",
        $sformatf(
            "hart %0d: W1 retired at cycle %0d, pc 0x%08h", h, w1.cycle, w1.pc)
    ));
    if (!ok) return;
    settle(h, st);
    if (inj) begin
      check_inj_taken(h, 1'b1, mask);
      check_ckpt_after_commit(h, w1, mask);
      pc = w1.pc + 4;
      wake(h, pc, "W1", c1);
    end else begin
      wake(h, w1.pc + 4, "W1", c1);
      wait_wfi(h, c0, 2, w2, ok);
      void'(chk(
          ok,
          "reach_wfi",
          $sformatf(
              "hart %0d: W2 retired at cycle %0d, pc 0x%08h", h, w2.cycle, w2.pc)
      ));
      if (!ok) return;
      settle(h, st);
      flip_ckpt(h, k, reg_value(k), mask);
      pc = w2.pc + 4;
      wake(h, pc, "W2", c1);
    end
    wait_event(h, 0, c1, ok);
    e = first_of(h, 0, c1);
    void'(chk(
        ok && count_of(
            h, 0, c1
        ) == 1 && count_of(
            h, KindLog, c0
        ) == 0 && count_of(
            h, KindCkpt, c0
        ) == 0,
        "ckpt_ue_escalation",
        $sformatf(
            "hart %0d: %0d uncorrected event(s), %0d corrected SECDED; expected 1, 0",
            h,
            count_of(
                h, 0, c1
            ),
            count_of(
                h, KindLog, c0
            ) + count_of(
                h, KindCkpt, c0
            ))
    ));
    if (!ok) return;
    void'(chk(
        e.syndrome[2:0] == 3'd0 && e.syndrome[8] == 1'b1 && e.syndrome[7:3] == 5'(k) &&
                  e.addr == pc,
        "ckpt_ue_escalation",
        $sformatf(
            "hart %0d: escalation cycle %0d addr 0x%08h syndrome 0x%04h; expected %s",
            h,
            e.cycle,
            e.addr,
            e.syndrome,
            $sformatf(
                "syndrome 0x%04h, addr 0x%08h (the rollback record's)", 16'h100 | 16'(k << 3), pc
            ))
    ));
    after_escalation(h, e, "checkpoint escalation", rs, ok);
  endtask

  virtual task stimulus();
    longint unsigned c0;
    longint unsigned rs;
    bit ok;
    phase_single(1, 39'h1 << 7, PlantReg, 39'h1 << 20);
    phase_single(2, 39'h1 << 35, 0, 39'h1 << 3);
    // Hart 3: back-door double-bit log error, then a run with a single-bit log injection.
    c0 = rcv_cycle;
    set_path(3, 1'b1);
    start_hart(3);
    run_log_double(3, c0, (39'h1 << 4) | (39'h1 << 30), 1'b0, 1'b1, rs, ok);
    if (ok) run_inj_single(3, rs, 39'h1 << 13, '0, 1'b1);
    // Hart 4: back-door double-bit checkpoint error, then the double-bit log and checkpoint
    // injections, then a single-bit checkpoint injection (check bit 2, codeword bit 34).
    c0 = rcv_cycle;
    set_path(4, 1'b1);
    start_hart(4);
    run_ckpt_double(4, c0, PlantReg, (39'h1 << 1) | (39'h1 << 22), 1'b0, 1'b1, rs, ok);
    if (ok) run_log_double(4, rs, (39'h1 << 6) | (39'h1 << 25), 1'b1, 1'b0, rs, ok);
    if (ok) run_ckpt_double(4, rs, PlantReg, (39'h1 << 0) | (39'h1 << 31), 1'b1, 1'b0, rs, ok);
    if (ok) run_inj_single(4, rs, '0, 39'h1 << 34, 1'b0);
    finish();
  endtask

  // ------------------------------------------------------------------ end of the run
  // Every rollback record of hart h has its corrected event (trigger code, checkpoint PC), in
  // order; the other corrected recovery events are the SECDED events counted by the phases.
  function void check_rollback_events_ecc();
    int unsigned k[MaxHarts];
    foreach (k[h]) k[h] = 0;
    foreach (rcv_emu_events[i]) begin
      rcv_emu_ev_t e = rcv_emu_events[i];
      int unsigned h = e.hart;
      if (e.src != idscp_pkg::ERR_SRC_RCV || e.sev != idscp_pkg::SEV_CORRECTED) continue;
      if (is_secded(e)) continue;
      if (h >= MaxHarts || k[h] >= env.sb.rb_log[h].size()) begin
        void'(chk(
            1'b0,
            "rollback_events",
            $sformatf(
                "corrected recovery event of hart %0d at cycle %0d without a rollback record",
                h,
                e.cycle)
        ));
        continue;
      end
      if (e.addr != env.sb.rb_log[h][k[h]].pc ||
          word_t'(e.syndrome[2:0]) != env.sb.rb_log[h][k[h]].cause)
        void'(chk(
            1'b0,
            "rollback_events",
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
    // Wake-ups of each run: W0, W1, W2, the last rollback of an escalating restore included.
    // Hart 3: 1 (escalation at the commit) + 3; hart 4: 3 + 1 + 2 + 3.
    for (int unsigned h = 1; h <= RcvHarts; h++) begin
      int unsigned expected = (h == 4) ? 9 : ((h == 3) ? 4 : 3);
      void'(chk(
          k[h] == env.sb.rb_log[h].size() && k[h] == expected,
          "rollback_events",
          $sformatf(
              "hart %0d: %0d rollback records, %0d rollback events, expected %0d of each",
              h,
              env.sb.rb_log[h].size(),
              k[h],
              expected)
      ));
    end
  endfunction

  virtual task check_end();
    word_t ue;
    word_t restarts;
    word_t stage;
    word_t v;
    int unsigned bad;
    check_rollback_events_ecc();
    for (int unsigned h = 1; h <= RcvHarts; h++) begin
      int unsigned n_log = (h <= 3) ? 1 : 0;
      int unsigned n_ckpt = (h == 3) ? 0 : ((h == 4) ? 2 : 1);
      int unsigned escalations = (h == 4) ? 3 : ((h == 3) ? 1 : 0);
      void'(chk(
          count_of(
              h, KindLog, 0
          ) == n_log && count_of(
              h, KindCkpt, 0
          ) == n_ckpt && count_of(
              h, 0, 0
          ) == escalations,
          "event_totals",
          $sformatf(
              "hart %0d: %0d corrected log, %0d corrected checkpoint, %0d uncorrected %s",
              h,
              count_of(
                  h, KindLog, 0
              ),
              count_of(
                  h, KindCkpt, 0
              ),
              count_of(
                  h, 0, 0
              ),
              $sformatf(
                  "events; expected %0d, %0d, %0d", n_log, n_ckpt, escalations
              ))
      ));
      // Snapshots: the registers after each wake-up (the last run of the hart).
      for (int unsigned s = 0; s < 2; s++) begin
        word_t base = StackTop - 32'h100 * word_t'(h - 1) - ((s == 0) ? 32'h100 : 32'h80);
        bad = 0;
        for (int unsigned r = 3; r < 32; r++) begin
          read_word(base + 4 * (r - 3), v);
          if (v != reg_value(r)) begin
            bad++;
            idscp_report::info(name, $sformatf(
                               "hart %0d snapshot %0d: x%0d = 0x%08h, expected 0x%08h",
                               h,
                               s + 1,
                               r,
                               v,
                               reg_value(
                                   r
                               )
                               ));
          end
        end
        void'(chk(
            bad == 0,
            "snapshot",
            $sformatf(
                "hart %0d snapshot %0d (after the wake-up from W%0d): %0d of 29 registers wrong",
                h,
                s + 1,
                s + 1,
                bad)
        ));
      end
      read_word(AuxBase + 4 * h, v);
      void'(chk(
          v == reg_value(
              PlantReg
          ),
          "snapshot",
          $sformatf(
              "hart %0d AUX (x%0d at the end) 0x%08h, expected 0x%08h",
              h,
              PlantReg,
              v,
              reg_value(
                  PlantReg
              ))
      ));
    end
    void'(chk(
        rcv_count_events(
            idscp_pkg::ERR_SRC_CMP_RF, idscp_pkg::SEV_UNCORRECTED, 0
        ) == 0 && rcv_count_events(
            idscp_pkg::ERR_SRC_CMP_RF, idscp_pkg::SEV_CORRECTED, 0
        ) == 0,
        "event_totals",
        "no register-file parity event"
    ));
    read_word(RcvUeRecords, ue);
    read_word(RcvRestarts, restarts);
    read_word(RcvStage, stage);
    void'(chk(
        ue == 4 && restarts == 4 && stage == 32'h18,
        "firmware_restarts",
        $sformatf(
            "firmware: %0d escalation records, %0d restarts, stage 0x%0h; expected 4, 4, 0x18",
            ue,
            restarts,
            stage)
    ));
    idscp_report::info(name, $sformatf("%0d checks, %0d failed (%s)", n_checks, n_failed, make_cmd
                       ));
    rcv_ecc_on = 1'b0;
  endtask

endclass
