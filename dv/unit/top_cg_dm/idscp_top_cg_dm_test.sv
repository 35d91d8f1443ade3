// idscp_top_cg_dm_test: clock gates of the debug module (debug chapter, section Clock gating),
// programs cg_cc and cg_cmp (the harts poll their command words). An APB transfer with setup
// cycle t has its access cycle a = t + 1.
//  dm_closed  no edge of any debug block's clock (hart blocks 0..N, system bus access) over
//             1,000 cycles without an APB transfer while the harts run, with an execute trigger
//             programmed on hart 1 and hart N held halted by its halt request; none either over
//             500 cycles with hart 1 halted as well, and none in the cycles after a transfer or
//             an access has ended (below);
//  dm_apb     every transfer completes in its first access cycle (pready in t + 1);
//  dm_read    the first read after an idle period (six periods of 100 to 400 cycles: different
//             phases) returns the trigger address written before, HART_CTRL[N] its held halt
//             bit, ID its constant; a read in the transfer after a write returns the written value
//             (the read data is taken in the setup cycle, from flops that keep their value with
//             the clock stopped);
//  dm_wake    every debug block has a gated edge in the access cycle a of each transfer (the write
//             takes effect at that edge: zero cycles of wake-up) and none in its setup cycle t or,
//             for a read without side effects, in a + 1;
//  dm_halt    the halt request of a HART_CTRL write reaches the compute pipeline in a + 1, one
//             cycle after the access cycle;
//  dm_acc     an abstract read of a GPR of halted hart 1: the hart block's clock has edges in a ..
//             a + 3 (the access cycle and the three busy cycles) and none from a + 4 until the
//             next transfer; the value agrees with the reference model;
//  dm_sba     a system bus read of a DTCM word started by the SB_ADDR write: the access block's
//             clock has edges in a .. a + 3 (the request leaves in a + 1, the TCM answers three
//             cycles later) and none from a + 8 until the next transfer; SB_DATA agrees with the
//             model memory;
//  dm_hor     halt on restart armed on hart 2 keeps that block's gate open (an edge in every one
//             of 100 cycles without a transfer); a restart by the control core (no APB transfer)
//             then halts the hart before its first instruction (no record after the pulse, halted
//             read afterwards); after the resume it runs its program from the restart PC.
// Faults this test catches: the enables without the access-cycle term (writes lost: dm_read,
// dm_halt, dm_wake), without the busy term of an access (dm_acc, dm_sba, the values), without the
// halt-on-restart term (dm_hor), or tied high (dm_closed).
class idscp_top_cg_dm_test extends idscp_top_cg_test;

  localparam int unsigned IdleWindow = 1000;
  localparam int unsigned HaltedWindow = 500;
  localparam int unsigned ReadRounds = 6;
  localparam int unsigned AccQuiet = 40;
  localparam int unsigned HorWindow = 100;
  localparam int unsigned HaltReqWait = 8;  // cycles to wait for the halt request's log entry
  localparam word_t NeverPc = 32'hFFFF_FFF0;
  localparam word_t DtcmWord = 32'h0010_0000;  // hart 0's data block (unused by the firmware)

  function new(string name, idscp_top_env env);
    super.new(name, env);
  endfunction

  virtual function void configure();
    super.configure();
    need("dm_apb");
    need("dm_read");
    need("dm_halt");
    need("dm_acc");
    need("dm_sba");
    need("dm_hor");
    if (gates) begin
      need("dm_closed");
      need("dm_wake");
    end
  endfunction

  static function logic [11:0] treg(int unsigned h, int unsigned k, logic [11:0] ofs);
    return 12'(HartBase + HartStride * h + ofs + 12'h00C * k);
  endfunction

  function void dm_closed_all(longint unsigned a, longint unsigned b, string what, int skip = -1);
    if (!gates) return;
    for (int unsigned h = 0; h <= num_harts; h++)
    if (int'(h) != skip) expect_closed("dm_closed", dm_gate(h), a, b, what);
    expect_closed("dm_closed", CgSba, a, b, what);
  endfunction

  // APB transfer: its setup and access cycles from the probes' log; pready in t + 1.
  task xfer(bit write, logic [11:0] addr, word_t wdata, output word_t rdata,
            output longint unsigned t, output longint unsigned a);
    // The transfer's setup cycle is after the current cycle (cg_cyc; now() is one cycle behind
    // it until the falling edge), and its completing cycle after the setup.
    longint unsigned e = cg_cyc + 1;
    logic slverr;
    env.apb.access(write, addr, wdata, 4'hF, rdata, slverr);
    t = ev_first(CG_EV_APB_SETUP, -1, e);
    a = ev_first(CG_EV_APB_READY, -1, t + 1);
    void'(chk(
        "dm_apb",
        slverr === 1'b0 && t != 0 && a == t + 1,
        $sformatf(
            "%s 0x%03h: setup in cycle %0d, pready in %0d, pslverr %b",
            write ? "write" : "read",
            addr,
            t,
            a,
            slverr)
    ));
  endtask

  // The gate checks of a transfer: edges in the access cycle a, none in the setup cycle t, and
  // for a read without side effects none in a + 1 (checked one cycle later).
  task check_xfer_gates(longint unsigned t, longint unsigned a, bit quiet_after, string what);
    if (!gates) return;
    env.wait_cycles(2);
    for (int unsigned g = CgDm0; g <= CgSba; g++) begin
      void'(chk(
          "dm_wake",
          cg_edge_at(
              g, a
          ) && !cg_edge_at(
              g, t
          ),
          $sformatf(
              "%s: gate %s: edge in the setup cycle %0d: %0d, in the access cycle %0d: %0d",
              what,
              cg_gate_name(
                  g
              ),
              t,
              cg_edge_at(
                  g, t
              ),
              a,
              cg_edge_at(
                  g, a
              ))
      ));
      if (quiet_after)
        void'(chk(
            "dm_wake",
            !cg_edge_at(
                g, a + 1
            ),
            $sformatf(
                "%s: gate %s has an edge in cycle %0d, after the access cycle",
                what,
                cg_gate_name(
                    g
                ),
                a + 1)
        ));
    end
  endtask

  virtual task scenario();
    word_t v;
    word_t st;
    word_t taddr[2];
    longint unsigned t;
    longint unsigned a;
    longint unsigned w0;
    longint unsigned q;
    longint unsigned p;
    cg_rec_t r;
    int unsigned nh = num_harts;
    // Trigger programmed on hart 1 (an address no hart executes), hart N halted.
    taddr[0] = NeverPc;
    taddr[1] = $urandom & ~32'h3;
    xfer(1'b1, treg(1, 0, TrigAddrOfs), taddr[0], v, t, a);
    xfer(1'b1, treg(1, 0, TrigCtrlOfs), 32'h1, v, t, a);
    xfer(1'b1, hreg(nh, HartCtrlOfs), CtrlHalt, v, t, a);
    wait_halted(nh, 1'b1, st);
    env.wait_cycles(SettleCycles);
    w0 = now() + 1;
    env.wait_cycles(IdleWindow);
    dm_closed_all(w0, now(), "no transfer, a trigger programmed, a hart halted");
    // First reads after idle periods.
    for (int unsigned k = 0; k < ReadRounds; k++) begin
      env.wait_cycles(100 + 50 * k + $urandom % 8);
      case (k % 3)
        0: begin
          xfer(1'b0, treg(1, 0, TrigAddrOfs), '0, v, t, a);
          void'(chk(
              "dm_read",
              v == taddr[0],
              $sformatf(
                  "first read after idle: TRIG_ADDR[1][0] = 0x%08h, written 0x%08h", v, taddr[0])
          ));
        end
        1: begin
          xfer(1'b0, hreg(nh, HartCtrlOfs), '0, v, t, a);
          void'(chk(
              "dm_read",
              (v & CtrlHalt) != 0,
              $sformatf(
                  "first read after idle: HART_CTRL[%0d] = 0x%0h, its halt request held", nh, v)
          ));
        end
        default: begin
          xfer(1'b0, DmId, '0, v, t, a);
          void'(chk(
              "dm_read",
              v == DmIdValue,
              $sformatf(
                  "first read after idle: ID = 0x%08h, expected 0x%08h", v, DmIdValue)
          ));
        end
      endcase
      check_xfer_gates(t, a, 1'b1, $sformatf("read after idle period %0d", k));
    end
    // A write with setup cycle t, then a read of the written value.
    env.wait_cycles(200);
    xfer(1'b1, treg(1, 1, TrigAddrOfs), taddr[1], v, t, a);
    check_xfer_gates(t, a, 1'b0, "TRIG_ADDR write");
    xfer(1'b0, treg(1, 1, TrigAddrOfs), '0, v, t, a);
    void'(chk(
        "dm_read",
        v == taddr[1],
        $sformatf(
            "TRIG_ADDR[1][1] reads 0x%08h after the write of 0x%08h", v, taddr[1])
    ));
    // Halt request of a running hart.
    env.wait_cycles(200);
    xfer(1'b1, hreg(1, HartCtrlOfs), CtrlHalt, v, t, a);
    check_xfer_gates(t, a, 1'b0, "HART_CTRL halt write");
    // The request of a + 1 enters the probes' log at the edge that ends a + 1, after xfer()
    // returns at the edge that ends a: wait for it (check_xfer_gates waits only with the gates).
    wait_ev(CG_EV_HALT_REQ, 0, a, HaltReqWait, q);
    void'(chk(
        "dm_halt",
        q == a + 1,
        $sformatf(
            "HART_CTRL[1] halt written in access cycle %0d, halt request at the pipeline in %0d",
            a,
            q)
    ));
    wait_halted(1, 1'b1, st);
    env.wait_cycles(SettleCycles);
    w0 = now() + 1;
    env.wait_cycles(HaltedWindow);
    dm_closed_all(w0, now(), "harts 1 and N halted, no transfer");
    // Abstract read of x19 (the command-word address) on halted hart 1.
    xfer(1'b1, hreg(1, AccCmdOfs), 32'd19, v, t, a);
    env.wait_cycles(AccQuiet);
    if (gates) begin
      void'(chk(
          "dm_acc",
          cg_edges_in(
              dm_gate(1), a, a + 3
          ) == 4,
          $sformatf(
              "abstract access with access cycle %0d: %0d edges of the hart block in %0d..%0d",
              a,
              cg_edges_in(
                  dm_gate(1), a, a + 3
              ),
              a,
              a + 3)
      ));
      expect_closed("dm_acc", dm_gate(1), a + 4, a + AccQuiet - 2, "after the abstract access");
    end
    xfer(1'b0, hreg(1, HartStatusOfs), '0, st, t, a);
    xfer(1'b0, hreg(1, AccDataOfs), '0, v, t, a);
    void'(chk(
        "dm_acc",
        !(st & (StAccBusy | StAccErr)) && v == env.sb.model[1].x[19],
        $sformatf(
            "abstract read of x19 on hart 1: 0x%08h (status 0x%0h), model 0x%08h",
            v,
            st,
            env.sb.model[1].x[19])
    ));
    // System bus read of a DTCM word.
    xfer(1'b1, SbCtrl, SbSize32 | SbReadOnAddr, v, t, a);
    env.wait_cycles(20);
    xfer(1'b1, SbAddr, DtcmWord, v, t, a);
    env.wait_cycles(AccQuiet);
    if (gates) begin
      void'(chk(
          "dm_sba",
          cg_edges_in(
              CgSba, a, a + 3
          ) == 4,
          $sformatf(
              "system bus read with access cycle %0d: %0d edges of the access block in %0d..%0d",
              a,
              cg_edges_in(
                  CgSba, a, a + 3
              ),
              a,
              a + 3)
      ));
      expect_closed("dm_sba", CgSba, a + 8, a + AccQuiet - 2, "after the system bus read");
    end
    xfer(1'b0, SbCtrl, '0, st, t, a);
    xfer(1'b0, SbData, '0, v, t, a);
    void'(chk(
        "dm_sba",
        !(st & (SbBusy | 32'h600)) && v == env.mem.read(
            DtcmWord, 4
        ),
        $sformatf(
            "system bus read of 0x%08h: 0x%08h (SB_CTRL 0x%0h), model 0x%08h",
            DtcmWord,
            v,
            st,
            env.mem.read(
                DtcmWord, 4
            ))
    ));
    // Resume harts 1 and N.
    xfer(1'b1, hreg(1, HartCtrlOfs), CtrlResume, v, t, a);
    xfer(1'b1, hreg(nh, HartCtrlOfs), CtrlResume, v, t, a);
    wait_halted(1, 1'b0, st);
    wait_halted(nh, 1'b0, st);
    // Halt on restart of hart 2 (hart 1 in bring-up, which has two harts: the last is hart 2).
    begin
      int unsigned h = 2;
      longint unsigned e;
      xfer(1'b1, hreg(h, HartCtrlOfs), CtrlHaltOnRestart, v, t, a);
      env.wait_cycles(10);
      w0 = now() + 1;
      env.wait_cycles(HorWindow);
      if (gates)
        void'(chk(
            "dm_hor",
            cg_edges_in(
                dm_gate(h), w0, now()
            ) == now() - w0 + 1,
            $sformatf(
                "halt on restart armed on hart %0d: %0d edges of its block in %0d cycles",
                h,
                cg_edges_in(
                    dm_gate(h), w0, now()
                ),
                now() - w0 + 1)
        ));
      e = now();
      restart_hart(h, p);
      env.wait_cycles(200);
      void'(chk(
          "dm_hor",
          p != 0 && recs_in(
              h, p, now()
          ) == 0,
          $sformatf(
              "hart %0d: restart pulse in cycle %0d, %0d records after it (halt on restart)",
              h,
              p,
              recs_in(
                  h, p, now()
              ))
      ));
      xfer(1'b0, hreg(h, HartStatusOfs), '0, st, t, a);
      void'(chk(
          "dm_hor",
          st[0],
          $sformatf(
              "hart %0d after the restart: HART_STATUS 0x%0h, expected halted", h, st)
      ));
      e = now();
      xfer(1'b1, hreg(h, HartCtrlOfs), CtrlResume, v, t, a);
      env.wait_cycles(300);
      if (!rec_first(h, e, r)) r.r.pc = '1;
      void'(chk(
          "dm_hor",
          r.r.pc == cmp_entry,
          $sformatf(
              "hart %0d after the resume: first record at 0x%08h, expected the restart PC",
              h,
              r.r.pc)
      ));
    end
    xfer(1'b1, treg(1, 0, TrigCtrlOfs), 32'h0, v, t, a);
  endtask

endclass
