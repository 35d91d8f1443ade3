// idscp_top_dbg_muldiv_test: debug halts of the control core more frequent than one multiply or
// divide takes (firmware dbg_muldiv_cc, constants of dbg_muldiv_test.h; no compute hart). The
// firmware runs the eight M operations on LFSR operands (division by zero and the signed
// overflow among them) and folds the results into a checksum. Through the APB debug port this
// class halts the control core HaltGap cycles after each resume (less than the 35 execute cycles
// of one multiply or divide, the control-core chapter) until the firmware's verdict arrives. At
// every halt it checks HART_STATUS (halted, cause 3 halt request), dpc against the reference
// model's next PC and that no instruction retires while the core is halted; then it resumes. The
// control-core chapter's rule, that a halt request waits for a multiply or divide in flight and
// halts after it, lets the program finish; the checksum and the iteration count are compared
// with the values computed here, and every retire record with the reference model (the retire
// scoreboard). Counted: the halts, and those whose last record before the halt is a multiply or
// divide (at least one expected).
class idscp_top_dbg_muldiv_test extends idscp_top_sys_test;

  // Firmware constants (dbg_muldiv_test.h).
  localparam int unsigned Iters = 48;
  localparam word_t Seed = 32'h1234_ABCD;
  localparam word_t Poly = 32'hEDB8_8320;
  localparam int unsigned AuxSum = 0;
  localparam int unsigned AuxIters = 1;
  // Debug module registers (doc/units/debug.rst).
  localparam logic [11:0] HartCtrl = idscp_dm_pkg::DM_HART_BASE + 12'(idscp_dm_pkg::HART_CTRL);
  localparam logic [11:0] HartStatus = idscp_dm_pkg::DM_HART_BASE + 12'(idscp_dm_pkg::HART_STATUS);
  localparam logic [11:0] AccCmd = idscp_dm_pkg::DM_HART_BASE + 12'(idscp_dm_pkg::HART_ACC_CMD);
  localparam logic [11:0] AccData = idscp_dm_pkg::DM_HART_BASE + 12'(idscp_dm_pkg::HART_ACC_DATA);
  localparam word_t CtrlHalt = 32'h1 << idscp_dm_pkg::CtrlHaltReq;
  localparam word_t CtrlResume = 32'h1 << idscp_dm_pkg::CtrlResume;
  localparam word_t StHalted = 32'h1 << idscp_dm_pkg::StatHalted;
  localparam word_t StAccBusy = 32'h1 << idscp_dm_pkg::StatAccBusy;
  localparam word_t StAccErr = 32'h1 << idscp_dm_pkg::StatAccErr;
  localparam int unsigned CauseHaltReq = 3;
  localparam word_t AccCsrDpc = (32'h1 << idscp_dm_pkg::AccCsr) | 32'h7B1;
  // Test parameters.
  localparam int unsigned HaltGap = 20;  // cycles from a resume to the next halt request
  localparam int unsigned PollLimit = 2000;
  localparam int unsigned DrainCycles = 8;  // a halt's last retire record reaches the scoreboard
  localparam int unsigned MinHalts = Iters;

  int unsigned halts;
  int unsigned halts_after_md;
  bit driver_ok;

  function new(string name, idscp_top_env env);
    super.new(name, env);
  endfunction

  virtual function void configure();
    cc_prog = "dbg_muldiv_cc";
    cmp_prog = cc_prog;  // no compute program: the firmware starts no hart
    hart_mask = 32'h0;
    max_cycles = 200000;
  endfunction

  // ------------------------------------------------------------------ expected results
  static function word_t lfsr(word_t s);
    return (s >> 1) ^ (s[0] ? Poly : 32'h0);
  endfunction

  static function word_t fold(word_t acc, word_t r, int unsigned i);
    return ({acc[26:0], acc[31:27]} ^ r) + word_t'(i);
  endfunction

  // The eight M results of a and b in the order MUL, MULH, MULHSU, MULHU, DIV, DIVU, REM, REMU,
  // as the ISA defines them (division by zero and the signed overflow included).
  static function void m_results(word_t a, word_t b, output word_t r[8]);
    longint sa = longint'(signed'(a));
    longint sb = longint'(signed'(b));
    longint ua = longint'({32'h0, a});
    longint ub = longint'({32'h0, b});
    longint p;
    r[0] = word_t'(sa * sb);
    p = sa * sb;
    r[1] = p[63:32];
    p = sa * ub;
    r[2] = p[63:32];
    p = ua * ub;
    r[3] = p[63:32];
    if (b == 0) begin
      r[4] = '1;
      r[5] = '1;
      r[6] = a;
      r[7] = a;
    end else begin
      if (a == 32'h8000_0000 && b == '1) begin
        r[4] = a;
        r[6] = '0;
      end else begin
        r[4] = word_t'(sa / sb);
        r[6] = word_t'(sa % sb);
      end
      r[5] = a / b;
      r[7] = a % b;
    end
  endfunction

  static function word_t expected_sum();
    word_t s = Seed;
    word_t acc = '0;
    for (int unsigned i = 0; i < Iters; i++) begin
      word_t a;
      word_t b;
      word_t r [8];
      s = lfsr(s);
      a = s;
      s = lfsr(s);
      b = s;
      if (i % 8 == 0) b = '0;
      if (i % 8 == 1) begin
        a = 32'h8000_0000;
        b = '1;
      end
      if (i % 8 == 2) b = b >> 20;
      m_results(a, b, r);
      foreach (r[k]) acc = fold(acc, r[k], i);
    end
    return acc;
  endfunction

  // ------------------------------------------------------------------ debug port
  task status(output word_t st);
    env.apb.read(HartStatus, st);
  endtask

  task wait_halted(bit want, output word_t st, output bit ok);
    ok = 1'b0;
    for (int unsigned i = 0; i < PollLimit && !ok; i++) begin
      status(st);
      ok = (st[idscp_dm_pkg::StatHalted] == want);
    end
  endtask

  task read_dpc(output word_t v, output bit err);
    word_t st;
    env.apb.write(AccCmd, AccCsrDpc);
    for (int unsigned i = 0; i < PollLimit; i++) begin
      status(st);
      if (!(st & StAccBusy)) break;
    end
    err = (st & (StAccErr | StAccBusy)) != 0;
    if (st & StAccErr) env.apb.write(HartStatus, StAccErr);
    env.apb.read(AccData, v);
  endtask

  // One halt: request, wait for halted, checks, resume. ok = 0 ends the driver.
  task halt_once(output bit ok);
    idscp_ref_pkg::idscp_ref_hart m = env.sb.model[0];
    word_t st;
    word_t dpc;
    bit err;
    int unsigned ret;
    env.apb.write(HartCtrl, CtrlHalt);
    wait_halted(1'b1, st, ok);
    if (!idscp_report::check(ok, name, $sformatf("halt %0d: no halt (status 0x%0h)", halts, st)))
      return;
    halts++;
    void'(idscp_report::check(
        ((st >> idscp_dm_pkg::StatCauseLo) & 32'h7) == CauseHaltReq,
        name,
        $sformatf(
            "halt %0d: status 0x%0h, expected cause %0d", halts, st, CauseHaltReq)
    ));
    env.wait_cycles(DrainCycles);
    ret = env.sb.retired[0];
    if (!env.sb.cc_status_seen && (m.last_class == idscp_ref_pkg::idscp_ref_hart::CLS_MUL ||
                                   m.last_class == idscp_ref_pkg::idscp_ref_hart::CLS_DIV))
      halts_after_md++;
    read_dpc(dpc, err);
    void'(idscp_report::check(
        !err && dpc == m.pc,
        name,
        $sformatf(
            "halt %0d: dpc 0x%08h (error %0d), model next PC 0x%08h", halts, dpc, err, m.pc)
    ));
    void'(idscp_report::check(
        env.sb.retired[0] == ret,
        name,
        $sformatf(
            "halt %0d: %0d records while halted", halts, env.sb.retired[0] - ret)
    ));
    // The resume clears the halt request in the same write (debug chapter).
    env.apb.write(HartCtrl, CtrlResume);
    wait_halted(1'b0, st, ok);
    void'(idscp_report::check(
        ok, name, $sformatf("halt %0d: still halted after the resume", halts)
    ));
  endtask

  task drive();
    bit ok = 1'b1;
    driver_ok = 1'b0;
    while (env.sb.retired[0] == 0) env.wait_cycles(1);
    while (ok && !env.sb.cc_status_seen && env.cycle() <= max_cycles) begin
      env.wait_cycles(HaltGap);
      halt_once(ok);
    end
    driver_ok = ok;
  endtask

  virtual task body();
    bit all_in;
    word_t v;
    word_t exp_sum = expected_sum();
    halts = 0;
    halts_after_md = 0;
    reset_and_boot();
    fork
      drive();
    join_none
    wait_verdicts(all_in);
    check_results();
    read_word(AuxBase + 4 * AuxSum, v);
    void'(idscp_report::check(
        v == exp_sum, name, $sformatf("checksum 0x%08h, expected 0x%08h", v, exp_sum)
    ));
    read_word(AuxBase + 4 * AuxIters, v);
    void'(idscp_report::check(
        v == Iters, name, $sformatf("iterations %0d, expected %0d", v, Iters)
    ));
    void'(idscp_report::check(driver_ok, name, "the halt driver stopped on a failed halt"));
    void'(idscp_report::check(
        halts >= MinHalts, name, $sformatf("%0d halts, at least %0d expected", halts, MinHalts)
    ));
    void'(idscp_report::check(
        halts_after_md > 0, name, "no halt right after a multiply or divide"
    ));
    idscp_report::info(name, $sformatf(
                       "%0d halts every %0d cycles after the resume, %0d after a multiply/divide",
                       halts,
                       HaltGap,
                       halts_after_md
                       ));
  endtask

endclass
