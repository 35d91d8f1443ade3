// idscp_top_ctq_full_test: a push into the full context queue completes at once with an error
// (firmware cc_ctq_full, or cc_ctq_full_2 in bring-up; constants of fp_test.h). The compute
// harts are never started: the firmware fills the queue (E words of an (E + 4)-word broadcast),
// pushes into the full queue, checks STATUS (overflow, level E, words to push unchanged) and INTC
// BUSERR bit 0 (the posted store's error), clears overflow with CMD bit 2, pushes once more, then
// kicks the watchdog, reads EMU bank 0's B_STATUS and aborts, and checks STATUS (aborted, level 0).
// This class checks, from the probes of idscp_top_ctq_full_probes.svh (the control core's
// register-fabric ports):
// * every request of the control core was answered;
// * the CTQ PUSH writes: E + 2 of them, the first E answered without error, the last two with
//   an error;
// * the own latency (from acceptance, or from the port's previous response) of every CTQ access
//   and of the EMU read is at most the register chapter's fabric latency for a block answering
//   in the next cycle (FabricLatency, t + 4), that of the watchdog kick at most FabricLatency - 1
//   plus the watchdog's 22-cycle crossing (the register chapter's 16 to 22 cycles); the figures
//   of the refused pushes, the abort, the kick and the EMU read are printed.
class idscp_top_ctq_full_test extends idscp_top_sys_test;

  localparam longint unsigned FabricLatency = 4;
  localparam longint unsigned WdtCrossing = 22;
  localparam longint unsigned WdtLatency = FabricLatency - 1 + WdtCrossing;
  localparam word_t CtqBase = idscp_regmap_pkg::CtqBase;
  localparam word_t WdtBase = idscp_regmap_pkg::WdtBase;
  localparam word_t EmuBase = idscp_regmap_pkg::EmuBase;
  localparam word_t BlockMask = 32'hFFFF_F000;

  function new(string name, idscp_top_env env);
    super.new(name, env);
  endfunction

  virtual function void configure();
    cc_prog = FpBringup ? "cc_ctq_full_2" : "cc_ctq_full";
    cmp_prog = cc_prog;  // no compute program
    hart_mask = 0;
    max_cycles = 100000;
  endfunction

  function void check_latency(ctq_full_acc_t a, string what, longint unsigned limit,
                              inout longint unsigned worst);
    if (a.own > worst) worst = a.own;
    void'(idscp_report::check(
        a.own <= limit,
        name,
        $sformatf(
            "%s at 0x%08h accepted at %0d answered at %0d: %0d cycles, limit %0d",
            what,
            a.addr,
            a.accepted,
            a.answered,
            a.own,
            limit)
    ));
  endfunction

  function void check_probes();
    int unsigned pushes = 0;
    longint unsigned worst_refused = 0;
    longint unsigned worst_ctq = 0;
    longint unsigned worst_kick = 0;
    longint unsigned worst_emu = 0;
    longint unsigned worst_abort = 0;
    bit kick_seen = 1'b0;
    bit emu_seen = 1'b0;
    bit abort_seen = 1'b0;
    foreach (ctq_full_out[p]) begin
      void'(idscp_report::check(
          ctq_full_out[p].size() == 0,
          name,
          $sformatf(
              "%0d register requests of port %0d never answered", ctq_full_out[p].size(), p)
      ));
    end
    foreach (ctq_full_log[i]) begin
      ctq_full_acc_t a = ctq_full_log[i];
      word_t blk = a.addr & BlockMask;
      logic [11:0] off = {a.addr[11:2], 2'b00};
      if (blk == CtqBase) begin
        if (a.write && off == idscp_regmap_pkg::CTQ_PUSH) begin
          bit refused = pushes >= FpEntries;
          pushes++;
          void'(idscp_report::check(
              a.error == refused,
              name,
              $sformatf(
                  "push %0d answered with error %0b, expected %0b", pushes, a.error, refused)
          ));
          if (refused) check_latency(a, "refused push", FabricLatency, worst_refused);
          else check_latency(a, "push", FabricLatency, worst_ctq);
        end else if (a.write && off == idscp_regmap_pkg::CTQ_CMD && abort_seen == 1'b0 &&
                     pushes >= FpEntries + 2) begin
          abort_seen = 1'b1;
          check_latency(a, "abort", FabricLatency, worst_abort);
        end else begin
          check_latency(a, "CTQ access", FabricLatency, worst_ctq);
        end
      end else if (blk == WdtBase && a.write && off == idscp_regmap_pkg::WDT_KICK) begin
        kick_seen = 1'b1;
        check_latency(a, "watchdog kick", WdtLatency, worst_kick);
      end else if (blk == EmuBase && !a.write && pushes >= FpEntries + 2) begin
        emu_seen = 1'b1;
        check_latency(a, "EMU read", FabricLatency, worst_emu);
      end
    end
    void'(idscp_report::check(
        pushes == FpEntries + 2,
        name,
        $sformatf(
            "%0d pushes answered, expected %0d", pushes, FpEntries + 2)
    ));
    void'(idscp_report::check(
        kick_seen && emu_seen && abort_seen,
        name,
        $sformatf(
            "kick %0b, EMU read %0b, abort %0b answered after the refused pushes",
            kick_seen,
            emu_seen,
            abort_seen)
    ));
    print_figure("CTQ refused push (full queue), worst own latency", worst_refused, "cycles");
    print_figure("CTQ abort with the queue full, own latency", worst_abort, "cycles");
    print_figure("watchdog kick with the queue full, own latency", worst_kick, "cycles");
    print_figure("EMU read with the queue full, own latency", worst_emu, "cycles");
  endfunction

  virtual task body();
    bit all_in;
    reset_and_boot();
    wait_verdicts(all_in);
    check_results();
    check_probes();
  endtask

endclass
