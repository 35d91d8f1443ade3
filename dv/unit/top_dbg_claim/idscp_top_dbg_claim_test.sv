// idscp_top_dbg_claim_test: a read of T_CLAIM by the debug module's system bus has no side
// effect (firmware cc_dbg_claim, program dbg_claim_cmp on hart 1 from the ITCM; in bring-up
// cc_dbg_claim_2 and dbg_claim_cmp_2, hart 1 from external memory; constants of
// dbg_claim_test.h). The firmware makes source 5 a level source of priority 3 enabled for target
// 1 and marks DBGC_MARK_SETUP; this class then raises the source's input. Hart 1 (external
// interrupts disabled in mie) polls meip and marks DBGC_MARK_PENDING. Then, through the APB
// debug port and the debug module's system bus (master DBG), this class:
// * reads T_CLAIM[1] twice: both reads return the claimable source with valid set (the value a
//   claim would return: the only pending enabled source, from the interrupt-controller and
//   register chapters);
// * reads PENDING[0] between and after them: source 5 stays pending;
// and writes DBGC_GO to the mailbox (through the AXI subordinate). Hart 1 checks that meip is
// still set and that its own claim returns the source (RESULT(1), checked by the base test),
// marks DBGC_MARK_CLAIMED; this class lowers the input and writes DBGC_LOWERED; the hart
// completes the source and checks it is no longer pending.
class idscp_top_dbg_claim_test extends idscp_top_sys_test;

  localparam bit Bringup = FpBringup;
  localparam int unsigned Hart = 1;
  localparam int unsigned Src = 5;
  localparam word_t ClaimValue = 32'h8000_0000 | word_t'(Src);
  localparam word_t MarkSetup = 32'h41;
  localparam word_t MarkPending = 32'h42;
  localparam word_t MarkClaimed = 32'h43;
  localparam word_t Go = 32'h60;
  localparam word_t Lowered = 32'h61;
  localparam word_t TClaimAddr = idscp_regmap_pkg::IntcBase +
      word_t'(idscp_regmap_pkg::INTC_TARGET) + idscp_regmap_pkg::IntcTargetStride * Hart +
      word_t'(idscp_regmap_pkg::INTC_T_CLAIM);
  localparam word_t PendingAddr = idscp_regmap_pkg::IntcBase +
      word_t'(idscp_regmap_pkg::INTC_PENDING);
  // Debug module system bus block (doc/units/debug.rst, rtl/debug/idscp_dm_pkg.sv).
  localparam logic [11:0] SbCtrl = idscp_dm_pkg::DM_SB_CTRL;
  localparam logic [11:0] SbAddr = idscp_dm_pkg::DM_SB_ADDR;
  localparam logic [11:0] SbData = idscp_dm_pkg::DM_SB_DATA;
  localparam word_t SbSize32 = 32'h2;
  localparam word_t SbReadOnAddrBit = 32'h1 << idscp_dm_pkg::SbReadOnAddr;
  localparam word_t SbBusyBit = 32'h1 << idscp_dm_pkg::SbBusy;
  localparam word_t SbErrMask = 32'h3 << idscp_dm_pkg::SbErrLo;
  localparam int unsigned PollLimit = 2000;
  localparam int unsigned MarkPolls = 4000;
  localparam int unsigned MarkPollGap = 20;

  bit driver_ok;

  function new(string name, idscp_top_env env);
    super.new(name, env);
  endfunction

  virtual function void configure();
    cc_prog = Bringup ? "cc_dbg_claim_2" : "cc_dbg_claim";
    cmp_prog = Bringup ? "dbg_claim_cmp_2" : "dbg_claim_cmp";
    cmp_entry = Bringup ? CmpEntryExt : CmpEntryTcm;
    hart_mask = 32'h1 << Hart;
    max_cycles = 300000;
  endfunction

  virtual function word_t expected_result(int unsigned h);
    return ClaimValue;
  endfunction

  // One word read through the debug module's system bus; returns the SB_CTRL error field.
  task sba_read(word_t a, output word_t v, output word_t err);
    word_t c;
    env.apb.write(SbCtrl, SbSize32 | SbReadOnAddrBit);
    env.apb.write(SbAddr, a);
    for (int unsigned i = 0; i < PollLimit; i++) begin
      env.apb.read(SbCtrl, c);
      if (!(c & SbBusyBit)) break;
    end
    err = (c & SbErrMask) >> idscp_dm_pkg::SbErrLo;
    env.apb.read(SbData, v);
  endtask

  task wait_mark(int unsigned h, word_t mark, output bit ok);
    word_t v;
    ok = 1'b0;
    for (int unsigned i = 0; i < MarkPolls && !ok; i++) begin
      read_word(MarkBase + 4 * h, v);
      ok = v == mark;
      if (!ok) env.wait_cycles(MarkPollGap);
    end
    void'(idscp_report::check(
        ok, name, $sformatf("mark 0x%0h of hart %0d never written", mark, h)
    ));
  endtask

  // A mailbox word written through the AXI subordinate; the model memory and the scoreboard's
  // mailbox history follow (the hart's load of it is then compared with the written value).
  task write_aux(word_t v);
    idscp_axi_pkg::axi_resp_e resp;
    word_t q[$];
    env.host.write32(AuxBase, v, resp);
    void'(idscp_report::check(
        resp == idscp_axi_pkg::AXI_RESP_OKAY,
        name,
        $sformatf(
            "subordinate write of 0x%08h answered %0d", AuxBase, resp)
    ));
    env.mem.write(AuxBase, v, 4);
    if (env.sb.mbox_hist.exists(AuxBase)) q = env.sb.mbox_hist[AuxBase];
    q.push_back(v);
    env.sb.mbox_hist[AuxBase] = q;
  endtask

  task check_pending(string when);
    word_t v;
    word_t err;
    sba_read(PendingAddr, v, err);
    void'(idscp_report::check(
        err == 0 && v[Src],
        name,
        $sformatf(
            "PENDING[0] 0x%08h (error %0d) %s: source %0d not pending", v, err, when, Src)
    ));
  endtask

  task drive();
    bit ok;
    word_t v;
    word_t err;
    driver_ok = 1'b0;
    wait_mark(0, MarkSetup, ok);
    if (!ok) return;
    env.irq.set_level(Src, 1'b1);
    wait_mark(Hart, MarkPending, ok);
    if (!ok) return;
    for (int unsigned k = 0; k < 2; k++) begin
      sba_read(TClaimAddr, v, err);
      void'(idscp_report::check(
          err == 0 && v == ClaimValue,
          name,
          $sformatf(
              "debug read %0d of T_CLAIM[%0d]: 0x%08h (error %0d), expected 0x%08h",
              k + 1,
              Hart,
              v,
              err,
              ClaimValue)
      ));
      check_pending($sformatf("after debug read %0d of T_CLAIM", k + 1));
    end
    write_aux(Go);
    wait_mark(Hart, MarkClaimed, ok);
    if (!ok) return;
    env.irq.set_level(Src, 1'b0);
    env.wait_cycles(20);
    write_aux(Lowered);
    driver_ok = 1'b1;
  endtask

  virtual task body();
    bit all_in;
    reset_and_boot();
    fork
      drive();
    join_none
    wait_verdicts(all_in);
    check_results();
    void'(idscp_report::check(driver_ok, name, "the debug-read sequence did not complete"));
  endtask

endclass
