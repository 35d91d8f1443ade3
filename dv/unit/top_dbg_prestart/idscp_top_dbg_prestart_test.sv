// idscp_top_dbg_prestart_test: compute harts halted by the debugger before their first start
// (compute-pipeline chapter, Run control: when run is 1 and the hart has not been started since
// reset or restart, it starts at restart_pc; until that start a halted hart's dpc reads
// restart_pc, an abstract write of dpc is ignored and a resume only leaves the halt; a start
// taken while the hart is halted loads dpc with restart_pc; debug chapter: a resume continues at
// dpc). Each run resets the complex with the compute harts held:
//  1. Before the control core is released the debugger writes HART_CTRL[h] = 1 for every hart h
//     of the run and waits for HART_STATUS[h] halted with cause 3 (and HALTED bit h); dpc reads
//     the reset value of RESTART_PC (0).
//  2. The firmware (cc_boot.c built with CMP_PRE_GATE and CMP_RUN_GATE) writes RESTART_PC[h] =
//     entry + 0xA40 and waits for the first gate word. Once the system bus reads that value in
//     RESTART_PC[h] and RUN still 0, dpc of each hart reads it. In run 1 a debugger write of dpc
//     (the value + 0x100) on each hart leaves it reading the value, and hart 1 is resumed here,
//     before RUN: it must leave the halt and retire nothing.
//  3. The test writes the first gate word (mailbox AUX(0), through the system bus); the firmware
//     writes RESTART_PC[h] = entry and waits for the go word. Once the system bus reads the entry
//     in RESTART_PC[h] and RUN still 0, dpc of each hart still halted reads the entry; in run 1
//     a dpc write (entry + 0x100) leaves it reading the entry, and in server-main hart 2 is
//     resumed here (it leaves the halt and retires nothing).
//  4. The test writes the go word (AUX(0)); the firmware sets RUN. Once the system bus reads the
//     run's RUN bits set, each hart still halted must be halted with cause 3, have retired
//     nothing and read dpc equal to the entry; a hart resumed before RUN must start at the entry,
//     the last restart PC.
//  5. The test resumes each halted hart (HART_CTRL[h] = 2, halt request cleared; the highest
//     hart first, 40 cycles apart): its first retire record comes after the resume at the
//     entry.
// The programs then run to their verdicts: every retire record is compared with the reference
// model started at the restart PC and with Spike's commit log, and the firmware's verdict and
// each hart's result and done words are checked.
//   run 0: hart 1 alone (server-main: cc_boot_tcm_g, crc_tcm from ITCM 0x2000; bring-up:
//          cc_boot_ext_g, crc_ext from external memory 0x8000_0000);
//   run 1: every compute hart (cc_boot_ext4_g with crc_ipc4, or cc_boot_ext2_g with crc_mt_2,
//          from external memory), hart 1 resumed in step 2, in server-main hart 2 in step 3.
// +prestart_run=<i> runs run i alone. Uses the register map and helpers of idscp_top_dbg_test;
// records pass through a filter that notes each hart's first record before the scoreboard
// compares it.
class idscp_top_dbg_prestart_test extends idscp_top_dbg_test;

  typedef struct {
    string cc_prog;
    string cmp_prog;
    word_t entry;
    int unsigned mask;
    int unsigned pre_resume;  // harts resumed while RESTART_PC holds its first value
    int unsigned early_resume;  // harts resumed once RESTART_PC holds the entry, before RUN
    bit dpc_write;  // debugger writes of dpc before RUN on every halted hart of the run
  } prestart_run_t;

  localparam word_t RcRestartPc = 32'h040;  // + 4 * hart
  localparam word_t RunGo = MboxBase + 32'hC0;  // AUX(0): the firmware's go word
  localparam word_t RunGoValue = 32'h5255_4E21;  // CMP_RUN_GATE of the _g firmware builds
  localparam word_t PreGateValue = 32'h5052_4531;  // CMP_PRE_GATE of the _g firmware builds
  localparam word_t PreEntryOfs = 32'hA40;  // first restart PC = entry + this (cc_boot.c)
  localparam word_t DpcWriteOfs = 32'h100;
  // Cycles after RUN is seen set before the harts are inspected (the run bit reaches the
  // pipeline in the cycle after the write; the start is taken a few cycles later).
  localparam int unsigned RunSettle = 40;
  localparam int unsigned ResumeGap = 40;
  localparam int unsigned FirstRecordCycles = 2000;

  prestart_run_t pruns[$];
  mailbox #(idscp_top_retire_item) pre_mbx;
  bit first_seen[MaxHarts];
  word_t first_pc[MaxHarts];
  longint unsigned first_cycle_of[MaxHarts];

  function new(string name, idscp_top_env env);
    super.new(name, env);
  endfunction

  function void add_prestart_run(string cc, string cmp, word_t entry, int unsigned mask,
                                 int unsigned pre_resume, int unsigned early_resume, bit dpc_write);
    prestart_run_t r;
    r.cc_prog = cc;
    r.cmp_prog = cmp;
    r.entry = entry;
    r.mask = mask;
    r.pre_resume = pre_resume;
    r.early_resume = early_resume;
    r.dpc_write = dpc_write;
    pruns.push_back(r);
  endfunction

  virtual function void configure();
    bit main_cfg = env.cfg.num_cmp_harts == 4;
    if (env.cfg.num_cmp_harts != 4 && env.cfg.num_cmp_harts != 2)
      idscp_report::fatal(name, $sformatf("no programs for %0d harts", env.cfg.num_cmp_harts));
    num_harts = env.cfg.num_cmp_harts + 1;
    if (main_cfg) begin
      add_prestart_run("cc_boot_tcm_g", "crc_tcm", CmpEntryTcm, 32'h2, 32'h0, 32'h0, 1'b0);
      add_prestart_run("cc_boot_ext4_g", "crc_ipc4", CmpEntryExt, 32'h1E, 32'h2, 32'h4, 1'b1);
    end else begin
      add_prestart_run("cc_boot_ext_g", "crc_ext", CmpEntryExt, 32'h2, 32'h0, 32'h0, 1'b0);
      add_prestart_run("cc_boot_ext2_g", "crc_mt_2", CmpEntryExt, 32'h6, 32'h2, 32'h0, 1'b1);
    end
    select_prestart_run(0);
    use_spike = 1'b1;
    max_cycles = 400000;
    env.axi_mem.rd_lat_min = 2;
    env.axi_mem.rd_lat_max = 10;
    foreach (checks[c]) checks[c] = 0;
    checks["prestart"]   = 0;
    checks["first_pc"]   = 0;
    checks["before_run"] = 0;
  endfunction

  // The CRC32 programs leave the check value in their result words.
  virtual function word_t expected_result(int unsigned h);
    return Crc32Check;
  endfunction

  function void select_prestart_run(int unsigned i);
    cc_prog   = pruns[i].cc_prog;
    cmp_prog  = pruns[i].cmp_prog;
    cmp_entry = pruns[i].entry;
    hart_mask = pruns[i].mask;
  endfunction

  // ------------------------------------------------------------------ first records
  task first_record_filter();
    idscp_top_retire_item it;
    forever begin
      int unsigned h;
      pre_mbx.get(it);
      h = it.r.hart;
      if (h < MaxHarts && !first_seen[h]) begin
        first_seen[h] = 1'b1;
        first_pc[h] = it.r.pc;
        first_cycle_of[h] = it.cycle;
      end
      env.sb.check(it);
    end
  endtask

  // The environment's consumer waits on the monitor's mailbox; the monitor is then given a new
  // one that only the filter reads.
  task insert_first_filter();
    env.wait_cycles(1);
    pre_mbx = new();
    env.mon.out_mbx = pre_mbx;
    fork
      first_record_filter();
    join_none
  endtask

  // ------------------------------------------------------------------ helpers
  // Reads a word through the system bus (no error allowed).
  task sba_read_word(word_t a, output word_t v);
    int unsigned err;
    sba_read(a, SbSize32, v, err);
    if (err != 0) begin
      void'(chk("prestart", 1'b0, $sformatf("system bus read at 0x%08h error %0d", a, err)));
      sba_clear_error(SbSize32);
    end
  endtask

  // dpc of hart h against exp (abstract read, no model update).
  task check_dpc_is(int unsigned h, word_t exp, string cat, string when);
    word_t dpc;
    read_csr(h, CsrDpc, dpc, cat);
    void'(chk(
        cat, dpc == exp, $sformatf("hart %0d %s: dpc 0x%08h, expected 0x%08h", h, when, dpc, exp)
    ));
  endtask

  // Halted with cause 3 and nothing retired.
  task check_still_halted(int unsigned h, string cat, string when);
    word_t st;
    status(h, st);
    void'(chk(
        cat,
        st[0] && cause_of(
            st
        ) == CauseHaltReq,
        $sformatf(
            "hart %0d %s: HART_STATUS 0x%0h (halted, cause 3)", h, when, st)
    ));
    void'(chk(
        cat,
        !first_seen[h],
        $sformatf(
            "hart %0d retired nothing %s (first record at 0x%08h, cycle %0d)",
            h,
            when,
            first_pc[h],
            first_cycle_of[h])
    ));
  endtask

  // Waits for hart h's first record after cycle from and checks it is at the restart PC. A hart
  // that did not start at its restart PC runs other code and never reaches its verdict: the run
  // ends here.
  task check_first_record(int unsigned h, longint unsigned from, string what);
    int unsigned n = 0;
    while (!first_seen[h] && n < FirstRecordCycles) begin
      env.wait_cycles(1);
      n++;
    end
    if (!chk(
            "prestart",
            first_seen[h],
            $sformatf(
                "hart %0d retires within %0d cycles of the %s", h, FirstRecordCycles, what)
        ))
      idscp_report::fatal(name, $sformatf("hart %0d did not start", h));
    if (!chk(
            "prestart",
            first_pc[h] == cmp_entry && first_cycle_of[h] > from,
            $sformatf(
                "hart %0d first record at 0x%08h (cycle %0d, %s at %0d), expected 0x%08h",
                h,
                first_pc[h],
                first_cycle_of[h],
                what,
                from,
                cmp_entry)
        ))
      idscp_report::fatal(name, $sformatf("hart %0d did not start at its restart PC", h));
  endtask

  // ------------------------------------------------------------------ flow
  // Step 1: every hart of the run is halted while the harts are held and the control core is
  // not yet released; RESTART_PC still holds its reset value 0.
  virtual task before_release();
    for (int unsigned h = 1; h < num_harts; h++) begin
      if (!hart_mask[h]) continue;
      halt_hart(h, "prestart");
      check_dpc_is(h, 32'h0, "before_run", "halted after reset, RESTART_PC at its reset value");
    end
  endtask

  // Steps 2 and 3: RESTART_PC[h] of every hart of the run holds pc (the firmware's first value,
  // then the entry), RUN is not yet set. The harts of halted_mask are still halted and read dpc
  // equal to pc (also after a dpc write when the run makes them); those of resume_mask are then
  // resumed, leave the halt and retire nothing. cat: the check category.
  task restart_pc_phase(int unsigned i, word_t pc, int unsigned halted_mask,
                        int unsigned resume_mask, string cat, string when);
    word_t v;
    for (int unsigned h = 1; h < num_harts; h++) begin
      int unsigned n = 0;
      if (!hart_mask[h]) continue;
      do begin
        sba_read_word(RcBase + RcRestartPc + 4 * h, v);
        n++;
      end while (v != pc && n < PollLimit);
      if (!chk(cat, v == pc, $sformatf("RESTART_PC[%0d] 0x%08h, expected 0x%08h", h, v, pc)))
        idscp_report::fatal(name, "the firmware never wrote the restart PC");
    end
    sba_read_word(RcBase + RcRun, v);
    if (!chk(cat, (v & hart_mask) == 0, $sformatf("RUN 0x%0h before the go word", v)))
      idscp_report::fatal(name, "RUN set before the go word");
    for (int unsigned h = 1; h < num_harts; h++) begin
      word_t d;
      bit err;
      if (!halted_mask[h]) continue;
      check_still_halted(h, cat, when);
      check_dpc_is(h, pc, cat, when);
      if (!pruns[i].dpc_write) continue;
      acc(h, AccCsr | AccWrite | CsrDpc, pc + DpcWriteOfs, d, err);
      void'(chk(cat, !err, $sformatf("hart %0d dpc write without error", h)));
      check_dpc_is(h, pc, cat, {when, " after a dpc write"});
    end
    for (int unsigned h = 1; h < num_harts; h++) begin
      word_t st;
      bit ok;
      if (!resume_mask[h]) continue;
      wr(hreg(h, HartCtrlOfs), CtrlResume);
      env.wait_cycles(ResumeSettle);
      wait_halted(h, 1'b0, st, ok);
      void'(chk(
          cat, ok, $sformatf("hart %0d resumed before RUN leaves the halt (status 0x%0h)", h, st)
      ));
    end
    env.wait_cycles(RunSettle);
    for (int unsigned h = 1; h < num_harts; h++) begin
      if (!resume_mask[h]) continue;
      void'(chk(
          cat,
          !first_seen[h],
          $sformatf(
              "hart %0d resumed before RUN retires nothing (first record at 0x%08h)",
              h,
              first_pc[h])
      ));
    end
  endtask

  // Writes a gate word of the firmware (mailbox AUX(0), through the system bus). The
  // scoreboard's history of the word holds the new value before the write, so that a firmware
  // load that sees it before the model memory is written is accepted.
  task write_gate(word_t value, string cat);
    word_t q[$];
    if (env.sb.mbox_hist.exists(RunGo)) q = env.sb.mbox_hist[RunGo];
    q.push_back(value);
    env.sb.mbox_hist[RunGo] = q;
    sba_write_ok(RunGo, value, SbSize32, cat);
  endtask

  // Step 4: the go word (written after go_cycle), then RUN.
  task set_run(output longint unsigned go_cycle);
    word_t v = '0;
    int unsigned n = 0;
    go_cycle = env.cycle();
    write_gate(RunGoValue, "prestart");
    do begin
      sba_read_word(RcBase + RcRun, v);
      n++;
    end while ((v & hart_mask) != hart_mask && n < PollLimit);
    if (!chk(
            "prestart",
            (v & hart_mask) == hart_mask,
            $sformatf(
                "RUN 0x%0h holds the run's harts 0x%0h", v, hart_mask)
        ))
      idscp_report::fatal(name, "the firmware never set the RUN bits");
    idscp_report::info(name, $sformatf("RUN 0x%0h seen at cycle %0d", v, env.cycle()));
  endtask

  virtual task body();
    int only = -1;
    // +prestart_run=<i> runs run i alone (for reading one run's failure).
    void'($value$plusargs("prestart_run=%d", only));
    insert_first_filter();
    foreach (pruns[i]) begin
      longint unsigned go_cycle;
      if (only >= 0 && i != only) continue;
      if (i != 0 && only < 0) begin
        print_stats();
        env.final_check();
      end
      select_prestart_run(i);
      idscp_report::info(name, $sformatf(
                         {
                           "run %0d: firmware %s, compute %s, harts 0x%0h, resumed before RUN ",
                           "0x%0h (at the first restart PC) and 0x%0h (at the entry)"
                         },
                         i,
                         cc_prog,
                         cmp_prog,
                         hart_mask,
                         pruns[i].pre_resume,
                         pruns[i].early_resume
                         ));
      foreach (first_seen[h]) first_seen[h] = 1'b0;
      load_files();
      env.axi_mem.mem.delete();
      reset_and_boot();
      restart_pc_phase(i, cmp_entry + PreEntryOfs, hart_mask, pruns[i].pre_resume, "first_pc",
                       "at the first restart PC");
      write_gate(PreGateValue, "first_pc");
      restart_pc_phase(i, cmp_entry, hart_mask & ~pruns[i].pre_resume, pruns[i].early_resume,
                       "before_run", "before RUN");
      set_run(go_cycle);
      env.wait_cycles(RunSettle);
      for (int unsigned h = 1; h < num_harts; h++) begin
        if (!hart_mask[h]) continue;
        if (pruns[i].pre_resume[h] || pruns[i].early_resume[h]) begin
          check_first_record(h, go_cycle, "go word");
        end else begin
          check_still_halted(h, "prestart", "after RUN");
          check_dpc_is(h, cmp_entry, "prestart", "halted after RUN");
        end
      end
      for (int unsigned h = num_harts - 1; h >= 1; h--) begin
        longint unsigned resume_cycle;
        if (!hart_mask[h] || pruns[i].pre_resume[h] || pruns[i].early_resume[h]) continue;
        wr(hreg(h, HartCtrlOfs), CtrlResume);
        resume_cycle = env.cycle();
        check_first_record(h, resume_cycle, "resume");
        env.wait_cycles(ResumeGap);
      end
      wait_done();
      check_results();
    end
    foreach (checks[c]) begin
      idscp_report::info(name, $sformatf("category %s: %0d checks", c, checks[c]));
      void'(idscp_report::check(checks[c] > 0, name, $sformatf("category %s ran no check", c)));
    end
  endtask

endclass
