// idscp_top_dbg_prestart_test: compute harts halted by the debugger before their first start
// (compute-pipeline chapter, Run control: when run is 1 and the hart has not been started since
// reset or restart, it starts at restart_pc; debug chapter: a resume continues at dpc). Each run
// resets the complex with the compute harts held; before the control core is released the
// debugger writes HART_CTRL[h] = 1 for every hart h of the run and waits for HART_STATUS[h]
// halted with cause 3 (and HALTED bit h). The firmware writes RESTART_PC[h] and sets RUN bit h
// (cc_boot.c); the test polls RUN through the system bus until the run's bits are set, waits,
// and then checks for each hart: still halted with cause 3, no retire record, dpc (abstract read
// of CSR 0x7B1) equal to the restart PC. It resumes each hart (HART_CTRL[h] = 2, halt request
// cleared) and checks that the hart's first retire record comes after the resume at the restart
// PC. The programs then run to their verdicts: every retire record is compared with the
// reference model started at the restart PC and with Spike's commit log, and the firmware's
// verdict and each hart's result and done words are checked.
//   run 0: hart 1 alone (server-main: cc_boot_tcm, crc_tcm from ITCM 0x2000; bring-up:
//          cc_boot_ext, crc_ext from external memory 0x8000_0000);
//   run 1: every compute hart (cc_boot_ext4 with crc_ipc4, or cc_boot_ext2 with crc_mt_2, from
//          external memory), resumed from the highest hart down, 40 cycles apart.
// Uses the register map and helpers of idscp_top_dbg_test; records pass through a filter that
// notes each hart's first record before the scoreboard compares it.
class idscp_top_dbg_prestart_test extends idscp_top_dbg_test;

  typedef struct {
    string cc_prog;
    string cmp_prog;
    word_t entry;
    int unsigned mask;
  } prestart_run_t;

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

  function void add_prestart_run(string cc, string cmp, word_t entry, int unsigned mask);
    prestart_run_t r;
    r.cc_prog = cc;
    r.cmp_prog = cmp;
    r.entry = entry;
    r.mask = mask;
    pruns.push_back(r);
  endfunction

  virtual function void configure();
    bit main_cfg = env.cfg.num_cmp_harts == 4;
    if (env.cfg.num_cmp_harts != 4 && env.cfg.num_cmp_harts != 2)
      idscp_report::fatal(name, $sformatf("no programs for %0d harts", env.cfg.num_cmp_harts));
    num_harts = env.cfg.num_cmp_harts + 1;
    if (main_cfg) begin
      add_prestart_run("cc_boot_tcm", "crc_tcm", CmpEntryTcm, 32'h2);
      add_prestart_run("cc_boot_ext4", "crc_ipc4", CmpEntryExt, 32'h1E);
    end else begin
      add_prestart_run("cc_boot_ext", "crc_ext", CmpEntryExt, 32'h2);
      add_prestart_run("cc_boot_ext2", "crc_mt_2", CmpEntryExt, 32'h6);
    end
    select_prestart_run(0);
    use_spike = 1'b1;
    max_cycles = 400000;
    env.axi_mem.rd_lat_min = 2;
    env.axi_mem.rd_lat_max = 10;
    foreach (checks[c]) checks[c] = 0;
    checks["prestart"] = 0;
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

  // ------------------------------------------------------------------ flow
  // Every hart of the run is halted while the harts are held and the control core is not yet
  // released.
  virtual task before_release();
    for (int unsigned h = 1; h < num_harts; h++) begin
      if (!hart_mask[h]) continue;
      halt_hart(h, "prestart");
    end
  endtask

  task wait_run_bits();
    word_t v = '0;
    int unsigned err = 0;
    int unsigned n = 0;
    do begin
      sba_read(RcBase + RcRun, SbSize32, v, err);
      if (err != 0) sba_clear_error(SbSize32);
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

  task check_held(int unsigned h);
    word_t st;
    word_t dpc;
    status(h, st);
    void'(chk(
        "prestart",
        st[0] && cause_of(
            st
        ) == CauseHaltReq,
        $sformatf(
            "hart %0d after RUN: HART_STATUS 0x%0h (halted, cause 3)", h, st)
    ));
    void'(chk(
        "prestart",
        !first_seen[h],
        $sformatf(
            "hart %0d retired nothing while halted (first record at 0x%08h, cycle %0d)",
            h,
            first_pc[h],
            first_cycle_of[h])
    ));
    read_csr(h, CsrDpc, dpc, "prestart");
    void'(chk(
        "prestart",
        dpc == cmp_entry,
        $sformatf(
            "hart %0d halted after RUN: dpc 0x%08h, expected the restart PC 0x%08h",
            h,
            dpc,
            cmp_entry)
    ));
  endtask

  task resume_and_check(int unsigned h);
    longint unsigned resume_cycle;
    int unsigned n = 0;
    wr(hreg(h, HartCtrlOfs), CtrlResume);
    resume_cycle = env.cycle();
    while (!first_seen[h] && n < FirstRecordCycles) begin
      env.wait_cycles(1);
      n++;
    end
    void'(chk(
        "prestart",
        first_seen[h],
        $sformatf(
            "hart %0d retires within %0d cycles of the resume", h, FirstRecordCycles)
    ));
    // A hart that did not start at its restart PC runs other code and never reaches its verdict:
    // the run ends here.
    if (!first_seen[h]) idscp_report::fatal(name, $sformatf("hart %0d did not start", h));
    if (!chk(
            "prestart",
            first_pc[h] == cmp_entry && first_cycle_of[h] > resume_cycle,
            $sformatf(
                "hart %0d first record at 0x%08h (cycle %0d, resume at %0d), expected the %s 0x%08h",
                h,
                first_pc[h],
                first_cycle_of[h],
                resume_cycle,
                "restart PC",
                cmp_entry)
        ))
      idscp_report::fatal(name, $sformatf("hart %0d did not start at its restart PC", h));
  endtask

  virtual task body();
    insert_first_filter();
    foreach (pruns[i]) begin
      if (i != 0) begin
        print_stats();
        env.final_check();
      end
      select_prestart_run(i);
      idscp_report::info(
          name, $sformatf(
          "run %0d: firmware %s, compute %s, harts 0x%0h", i, cc_prog, cmp_prog, hart_mask));
      foreach (first_seen[h]) first_seen[h] = 1'b0;
      load_files();
      env.axi_mem.mem.delete();
      reset_and_boot();
      wait_run_bits();
      env.wait_cycles(RunSettle);
      for (int unsigned h = 1; h < num_harts; h++) if (hart_mask[h]) check_held(h);
      for (int unsigned h = num_harts - 1; h >= 1; h--) begin
        if (!hart_mask[h]) continue;
        resume_and_check(h);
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
