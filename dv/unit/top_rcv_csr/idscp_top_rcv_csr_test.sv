// idscp_top_rcv_csr_test: the writable CSRs in the checkpoint (recovery unit chapter, State
// per hart, CSRs; Rollback; EMU events; Escalation). Harts 1..4 run rcv_csr (the CRC32 passes
// of rcv_crc with mscratch, mtvec, mepc, mie, mcause, mtval and mstatus.MPIE written first and
// read back after every pass). Each step acts at the start of a pass of one hart (its MARK
// store; the pass reads no CSR before its end) and is followed by a ROLLBACK command of the run
// controller for that hart:
// 1. on each hart, one bit of one CSR flop inverted for one cycle (an upset; the flop keeps it):
//    the rollback restores the CSRs from the checkpoint;
// 2. on each hart, an upset of one CSR flop and a single-bit error planted in the copy word of
//    the same CSR (a data bit, a check bit, the MPIE bit itself): the rollback restores the
//    corrected value and reports a corrected event (syndrome[2:0] = 7, [7:3] = the word);
// 3. on hart 4, an upset of mtvec and a double-bit error planted in the copy word of mscratch:
//    the rollback record and its event, then the restore escalates (uncorrected event,
//    syndrome[9:8] = 3, [7:3] = 6, [2:0] = 0; no CSR written: mtvec keeps the upset, mscratch
//    its value), and the firmware restarts the hart, which runs its program again.
// Expected values: the retire streams against the reference model and Spike (which know no
// upset: every CSR read after a rollback must return the value written), the program's own
// compare (RESULT(h)), and the chapter's event fields. Checks besides: one rollback record of
// trigger 4 per command, each with its corrected event; no CSR read of the
// hart between an upset and its rollback record or escalation (the upset was not read before);
// the firmware's escalation count and restart; every buffer CRC32 exact (base test).
class idscp_top_rcv_csr_test extends idscp_top_rcv_test;

  localparam int unsigned EventWait = 40000;
  // The first MARK store of a hart comes after its table and buffer (about 50,000 cycles with
  // four harts running).
  localparam int unsigned MarkWait = 400000;
  localparam word_t TrigCsrCe = 32'd7;
  localparam int unsigned SynDouble = 8;
  localparam int unsigned SynCsrWord = 9;
  // Step 1: the CSR and bit of each hart's upset (index h; 0 unused).
  localparam int UpCsr[5] = '{-1, RcsrMscratch, RcsrMtvec, RcsrMepc, RcsrMie};
  localparam int unsigned UpBit[5] = '{0, 9, 12, 5, 7};
  // Step 2: the CSR, its flop bit and the copy word's codeword bit (word = the CSR's number).
  localparam int SeCsr[5] = '{-1, RcsrMcause, RcsrMtval, RcsrMstatus, RcsrMscratch};
  localparam int unsigned SeBit[5] = '{0, 3, 20, 0, 30};
  localparam int unsigned SeCode[5] = '{0, 3, 36, 7, 0};
  // Step 3 (hart 4): mtvec bit 4, mscratch word codeword bits 5 and 21.
  localparam int unsigned DeHart = 4;
  localparam int unsigned DeMtvecBit = 4;
  localparam logic [38:0] DeMask = (39'd1 << 5) | (39'd1 << 21);

  typedef struct {
    int unsigned hart;
    longint unsigned cycle;
    longint unsigned done;  // cycle of its rollback record or escalation event
  } upset_t;
  upset_t upsets[$];
  int unsigned cmds[MaxHarts];
  // Step 2: per hart the index of its rollback record in rb_log (-1: none).
  int se_rb[MaxHarts];
  // Step 3: the CSR flops of the hart at the escalation event.
  bit de_seen = 1'b0;
  logic [31:0] de_mtvec;
  logic [31:0] de_mscratch;

  function new(string name, idscp_top_env env);
    super.new(name, env);
  endfunction

  virtual function void configure();
    super.configure();
    cmp_prog   = "rcv_csr";
    max_cycles = 900000;
  endfunction

  // The values that rcv_csr.c writes (hart h).
  static function logic [31:0] prog_mscratch(int unsigned h);
    return 32'h5C5C_0000 ^ (32'(h) * 32'h0101_0101);
  endfunction
  static function logic [31:0] prog_mtvec(int unsigned h);
    return 32'h8000_4000 + 32'(h) * 32'h40;
  endfunction

  // At hart h's next MARK store: CSR c (-1: none) inverted at bit b, copy word w (-1: none)
  // inverted at the bits of m. Returns when done.
  task upset_at_mark(int unsigned h, int c, int unsigned b, int w, logic [38:0] m);
    int unsigned k = 0;
    upset_t u;
    rcsr_csr  = c;
    rcsr_bit  = b;
    rcsr_word = w;
    rcsr_mask = m;
    rcsr_done = 1'b0;
    rcsr_hart = h;
    while (!rcsr_done && k < MarkWait) begin
      env.wait_cycles(1);
      k++;
    end
    rcsr_hart = 0;
    void'(idscp_report::check(rcsr_done, name, $sformatf("hart %0d: no MARK store", h)));
    u.hart  = h;
    u.cycle = rcsr_cycle;
    u.done  = 0;
    upsets.push_back(u);
  endtask

  // ROLLBACK command for hart h; waits for its rollback record or an escalation event.
  task rollback_and_wait(int unsigned h);
    int unsigned w = 0;
    int unsigned n0 = rcsr_rb_cycles[h].size();
    int unsigned e0 = rcv_count_events(idscp_pkg::ERR_SRC_RCV, idscp_pkg::SEV_UNCORRECTED, h);
    rollback_cmd(word_t'(1) << h);
    cmds[h]++;
    while (rcsr_rb_cycles[h].size() == n0 && rcv_count_events(
        idscp_pkg::ERR_SRC_RCV, idscp_pkg::SEV_UNCORRECTED, h
    ) == e0 && w < EventWait) begin
      env.wait_cycles(1);
      w++;
    end
    void'(idscp_report::check(
        w < EventWait, name, $sformatf("hart %0d: no rollback record after the command", h)
    ));
    upsets[$].done = rcv_cycle;
  endtask

  virtual task stimulus();
    foreach (cmds[h]) cmds[h] = 0;
    foreach (se_rb[h]) se_rb[h] = -1;
    start();
    for (int unsigned h = 1; h <= RcvHarts; h++) begin
      upset_at_mark(h, UpCsr[h], UpBit[h], -1, '0);
      rollback_and_wait(h);
    end
    for (int unsigned h = 1; h <= RcvHarts; h++) begin
      upset_at_mark(h, SeCsr[h], SeBit[h], SeCsr[h], 39'd1 << SeCode[h]);
      rollback_and_wait(h);
      se_rb[h] = env.sb.rb_log[h].size() - 1;
    end
    upset_at_mark(DeHart, RcsrMtvec, DeMtvecBit, RcsrMscratch, DeMask);
    rollback_and_wait(DeHart);
    for (int unsigned w = 0; w < EventWait && !de_seen; w++) begin
      de_seen = rcv_count_events(idscp_pkg::ERR_SRC_RCV, idscp_pkg::SEV_UNCORRECTED, DeHart) != 0;
      if (!de_seen) env.wait_cycles(1);
    end
    upsets[$].done = rcv_cycle;
    de_mtvec = rcsr_mtvec[DeHart];
    de_mscratch = rcsr_mscratch[DeHart];
    finish();
  endtask

  // No CSR read of the hart between an upset and the hart's next rollback record or escalation.
  function void check_upsets();
    foreach (upsets[i]) begin
      upset_t u = upsets[i];
      int unsigned reads = 0;
      foreach (rcsr_reads[u.hart][k]) begin
        if (rcsr_reads[u.hart][k] >= u.cycle && rcsr_reads[u.hart][k] <= u.done) reads++;
      end
      void'(idscp_report::check(
          reads == 0 && u.done > u.cycle,
          name,
          $sformatf(
              "hart %0d: upset at cycle %0d, rollback or escalation at %0d, %0d CSR reads between",
              u.hart,
              u.cycle,
              u.done,
              reads)
      ));
    end
  endfunction

  // The recovery unit's events: every rollback record has its corrected event (trigger code,
  // checkpoint PC), in order; a corrected CSR-word event for each rollback of step 2, with the
  // word and the rollback's checkpoint PC, and no other; one escalation, of step 3.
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
      if (h >= MaxHarts) begin
        idscp_report::error(name, $sformatf("recovery event of hart %0d", h));
        continue;
      end
      if (e.sev == idscp_pkg::SEV_UNCORRECTED) begin
        esc++;
        void'(idscp_report::check(
            h == DeHart && e.syndrome == ((16'd1 << SynCsrWord) | (16'd1 << SynDouble) |
                                          (16'(RcsrMscratch) << 3)),
            name,
            $sformatf(
                "escalation event: hart %0d syndrome 0x%0h, expected hart %0d syndrome 0x%0h",
                h,
                e.syndrome,
                DeHart,
                (16'd1 << SynCsrWord) | (16'd1 << SynDouble) | (16'(RcsrMscratch) << 3))
        ));
        continue;
      end
      if (word_t'(e.syndrome[2:0]) == TrigCsrCe) begin
        int r = se_rb[h];
        csr_ev[h]++;
        if (r < 0 || r >= env.sb.rb_log[h].size()) begin
          idscp_report::error(
              name, $sformatf(
              "hart %0d: corrected CSR-word event at cycle %0d without its step", h, e.cycle));
          continue;
        end
        void'(idscp_report::check(
            e.syndrome == (16'(TrigCsrCe) | (16'(SeCsr[h]) << 3)) &&
                e.addr == env.sb.rb_log[h][r].pc,
            name,
            $sformatf(
                "hart %0d: CSR-word event addr 0x%08h syndrome 0x%0h, expected 0x%08h and 0x%0h",
                h,
                e.addr,
                e.syndrome,
                env.sb.rb_log[h][r].pc,
                16'(TrigCsrCe) | (16'(SeCsr[h]) << 3))
        ));
        continue;
      end
      if (k[h] >= env.sb.rb_log[h].size()) begin
        idscp_report::error(
            name, $sformatf(
            "corrected recovery event of hart %0d at cycle %0d without a record", h, e.cycle));
        continue;
      end
      void'(idscp_report::check(
          e.addr == env.sb.rb_log[h][k[h]].pc &&
              word_t'(e.syndrome[2:0]) == env.sb.rb_log[h][k[h]].cause && e.syndrome[15:3] == 0,
          name,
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
      void'(idscp_report::check(
          k[h] == env.sb.rb_log[h].size() && csr_ev[h] == 1,
          name,
          $sformatf(
              "hart %0d: %0d rollback records, %0d rollback events, %0d CSR-word events (1)",
              h,
              env.sb.rb_log[h].size(),
              k[h],
              csr_ev[h])
      ));
    end
    void'(idscp_report::check(esc == 1, name, $sformatf("%0d escalation events, expected 1", esc)));
    void'(idscp_report::check(
        rcv_count_events(
            idscp_pkg::ERR_SRC_CMP_RF, idscp_pkg::SEV_UNCORRECTED, 0
        ) == 0,
        name,
        "a register-file parity stop event of a hart with checkpointing active"
    ));
  endfunction

  virtual task check_end();
    word_t ue;
    word_t restarts;
    word_t stage;
    check_events();
    for (int unsigned h = 1; h <= RcvHarts; h++) begin
      void'(idscp_report::check(
          rollbacks_of(
              h
          ) == cmds[h] && rollbacks_of(
              h, TrigCommand
          ) == cmds[h],
          name,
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
    check_upsets();
    // Step 3: no CSR written by the escalated restore.
    void'(idscp_report::check(
        de_seen && de_mtvec == (prog_mtvec(
            DeHart
        ) ^ (32'd1 << DeMtvecBit)) && de_mscratch == prog_mscratch(
            DeHart
        ),
        name,
        $sformatf(
            "hart %0d after the escalation: mtvec 0x%08h mscratch 0x%08h, expected 0x%08h 0x%08h",
            DeHart,
            de_mtvec,
            de_mscratch,
            prog_mtvec(
                DeHart
            ) ^ (32'd1 << DeMtvecBit),
            prog_mscratch(
                DeHart
            ))
    ));
    read_word(RcvUeRecords, ue);
    read_word(RcvRestarts, restarts);
    read_word(RcvStage, stage);
    void'(idscp_report::check(
        ue == 1 && restarts == 1 && stage == (32'h1 << DeHart),
        name,
        $sformatf(
            "firmware: %0d escalation records, %0d restarts, stage 0x%0h; expected 1, 1, 0x%0h",
            ue,
            restarts,
            stage,
            32'h1 << DeHart)
    ));
    void'(idscp_report::check(
        rcv_restart_cycles[DeHart].size() == 1,
        name,
        $sformatf(
            "hart %0d: %0d restart pulses, expected one", DeHart, rcv_restart_cycles[DeHart].size())
    ));
  endtask

  virtual task run();
    rcsr_probe_clear();
    rcsr_test = this;
    super.run();
    rcsr_test = null;
  endtask

endclass
