// tb_ctq: unit test of the context transfer queue idscp_ctq_top, written from the CTQ unit
// chapter (doc/units/ctq.rst) and the CTQ and hart fast-page tables of the register chapter.
// The bench (idscp_ctq_bench) drives every input at the falling clock edge and compares, in
// every cycle, every output with the reference model dv/ref/idscp_ref_ctq.sv: register and
// fast-page responses (valid, hart, error, rdata), rb_req_ready_o (constant 1: a PUSH into a full
// queue is refused with an error and sets STATUS.overflow), fp_req_ready_o (0 for a request of a
// hart whose waiting-pop slot is not EMPTY, and for every request in the cycle after a ready slot
// was passed over for an accepted request), peek_o (dest, avail, the available words), the
// words the hit-path pops read, hb_set_o, handover_irq_o, done_irq_o and err_o.
// Phases (idscp_ctq_test): reset values and the whole register block (holes, byte addresses,
// read-only STATUS, PUSH/CMD outside a transfer), fast-page requests of every kind while idle;
// CONFIG rules (illegal masks, count 0, partial strobes, CONFIG while ACTIVE, acknowledge, abort
// and acknowledge together); the full queue (refused pushes, overflow, CMD bit 2 alone and with
// bits 0 and 1, CONFIG keeps overflow, abort clears it, a push in the cycle a pop frees an entry);
// per-hart waiting slots (every hart waiting, answers in round-robin order, other harts'
// requests while pops wait, abort and cancel of several waiting pops, an error kept after the
// cancel falls); a passed-over slot (hart 1's pop waits while the other harts and hart 0 send a
// fast-page request in every cycle: each word reaches hart 1 within the chapter's bound, no
// request is held more than one cycle); broadcast transfers with back-to-back pushes into a full
// queue (refused pushes presented again) and slow harts, then with fast-page pops only (waiting
// pops);
// shared-stream transfers (extra pushes past the count); abort of a broadcast after hart 1
// consumed half the context (with and without a hit-path pop or a fast-page pop next to the
// abort), abort of a waiting pop; random transfers on random masks (legal and not) and counts,
// both modes, random gaps, strobes, aborts, hart_cancel_i, register reads, and resets under
// traffic; then random transfers with upsets: one bit of ONE copy (copy_a_q, copy_b_q or
// copy_c_q) of a random idscp_tmr_reg of the design (idscp_ctq_upset_paths.svh) forced from a
// falling edge to the next rising edge: every result stays that of the model, and each upset
// gives exactly one err_o event (ERR_SRC_CTQ_VOTER, SEV_CORRECTED) in the next cycle.
// Concurrent assertions of this module, from the ports and the model's passed-over flag: a request
// of a hart is held back (fp_req_ready_o low) only while that hart has a CTQ_POP accepted and not
// answered or in a cycle in which the model holds every request (a passed-over slot); a request
// of a hart without a pop outstanding is held at most one cycle (from the ports alone: no request
// is accepted in a held cycle, so the next cycle is not held); every fast-page response names a
// hart with a request outstanding, rb_req_ready_o is 1.
// Readings of the chapter taken here:
// * It rises at the first accepted PUSH for every destination, also for a hart that got an
//   error pop earlier in the same transfer; when the first PUSH and an answered pop of the same
//   hart fall in one cycle, its level is not checked until the transfer ends.
// * Fast-page error responses and the HEARTBEAT response carry rdata 0, counted in their own
//   category (fp_rsp_rdata_error).
// * peek_o words are compared only where avail says they are valid.
// * CTQ_STATUS returns the values of its cycle t: a CMD abort accepted in the same cycle does not
//   show in it (bit 9 is "state ABORTED", and that state starts in t + 1, like the count and the
//   destination bit of the same response).
// * "No waiting slot is ready" (the condition for a new CTQ_POP to take a word at once) counts
//   every ready slot, error-ready ones included.
// * The hit-path requester never commits a pop whose avail[0] fell after an abort (the load-store
//   unit's rule: a committed pop that is not available is a protocol error, not driven); a commit
//   in the abort's own cycle is driven (the chapter: it is ignored).
// Checks are counted per category and printed; a category without any check, a coverage point
// never hit, or any mismatch fails the test.
`include "idscp_tb_cfg.svh"

module tb_ctq;

  import idscp_ctq_tb_pkg::*;

  localparam int unsigned MaxCycles = 3_000_000;
  localparam int unsigned HalfPeriod = 5;
  localparam int unsigned UpsetDelay = 2;  // after the falling edge, after the bench drove

  idscp_ctq_if u_if ();

  idscp_ctq_top #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i         (u_if.clk),
      .rst_ni        (u_if.rst_n),
      .rb_req_valid_i(u_if.rb_req_valid),
      .rb_req_ready_o(u_if.rb_req_ready),
      .rb_req_i      (u_if.rb_req),
      .rb_rsp_valid_o(u_if.rb_rsp_valid),
      .rb_rsp_o      (u_if.rb_rsp),
      .peek_o        (u_if.peek),
      .pop_valid_i   (u_if.pop_valid),
      .pop_hart_i    (u_if.pop_hart),
      .fp_req_valid_i(u_if.fp_req_valid),
      .fp_req_ready_o(u_if.fp_req_ready),
      .fp_req_i      (u_if.fp_req),
      .fp_rsp_valid_o(u_if.fp_rsp_valid),
      .fp_rsp_o      (u_if.fp_rsp),
      .hart_cancel_i (u_if.hart_cancel),
      .hb_set_o      (u_if.hb_set),
      .handover_irq_o(u_if.handover_irq),
      .done_irq_o    (u_if.done_irq),
      .err_o         (u_if.err)
  );

  initial u_if.clk = 1'b0;
  always #(HalfPeriod) u_if.clk = ~u_if.clk;
  initial u_if.rst_n = 1'b0;

  int unsigned n_cycles = 0;
  always @(posedge u_if.clk) begin
    n_cycles <= n_cycles + 1;
    if (n_cycles > MaxCycles) idscp_dv_pkg::idscp_report::fatal("tb_ctq", "cycle watchdog");
  end

  // ------------------------------------------------------------------------------ upsets
  logic [1023:0] upset_val;

  `define IDSCP_CTQ_UPSET_COPY(PATH, COPY) \
  begin \
    upset_val = '0; \
    upset_val[$bits(u_dut.PATH.COPY)-1:0] = u_dut.PATH.COPY; \
    upset_val[bit_idx % $bits(u_dut.PATH.COPY)] = ~upset_val[bit_idx % $bits(u_dut.PATH.COPY)]; \
    force u_dut.PATH.COPY = upset_val[$bits(u_dut.PATH.COPY)-1:0]; \
    @(posedge u_if.clk); \
    release u_dut.PATH.COPY; \
  end

  `define IDSCP_CTQ_UPSET_REG(IDX, PATH) \
  IDX: begin \
    case (copy) \
      0: `IDSCP_CTQ_UPSET_COPY(PATH, copy_a_q) \
      1: `IDSCP_CTQ_UPSET_COPY(PATH, copy_b_q) \
      default: `IDSCP_CTQ_UPSET_COPY(PATH, copy_c_q) \
    endcase \
  end

  task automatic inject(int unsigned idx, int unsigned copy, int unsigned bit_idx);
    case (idx)
      `include "idscp_ctq_upset_paths.svh"
      default: ;
    endcase
  endtask

  int unsigned n_injected = 0;
  initial begin
    forever begin
      @(negedge u_if.clk);
      #(UpsetDelay);
      if (u_if.upset_req) begin
        u_if.upset_req = 1'b0;
        inject(u_if.upset_idx % `IDSCP_CTQ_UPSET_NUM, u_if.upset_copy, u_if.upset_bit);
        n_injected++;
      end
    end
  end

  // ------------------------------------------------------------------------------ assertions
  // Register bus: a request waiting for ready keeps its payload; one response per request.
  a_rb_hold :
  assert property (@(posedge u_if.clk) disable iff (!u_if.rst_n)
                   (u_if.rb_req_valid && !u_if.rb_req_ready) |=>
                   (u_if.rb_req_valid && $stable(
      u_if.rb_req
  )));
  a_fp_hold :
  assert property (@(posedge u_if.clk) disable iff (!u_if.rst_n)
                   (u_if.fp_req_valid && !u_if.fp_req_ready) |=>
                   (u_if.fp_req_valid && $stable(
      u_if.fp_req
  )));
  a_rb_rsp_after_req :
  assert property (@(posedge u_if.clk) disable iff (!u_if.rst_n)
                   (u_if.rb_req_valid && u_if.rb_req_ready) |=> u_if.rb_rsp_valid);
  a_rb_rsp_only_after_req :
  assert property (@(posedge u_if.clk) disable iff (!u_if.rst_n)
                   !(u_if.rb_req_valid && u_if.rb_req_ready) |=> !u_if.rb_rsp_valid);
  // No register request waits (a PUSH into a full queue is refused, not held).
  a_rb_ready :
  assert property (@(posedge u_if.clk) disable iff (!u_if.rst_n) u_if.rb_req_ready);
  // Per hart, from the ports: a CTQ_POP accepted and not yet answered (a pop that may wait).
  logic [7:0] pop_out;
  always_ff @(posedge u_if.clk or negedge u_if.rst_n) begin
    if (!u_if.rst_n) begin
      pop_out <= '0;
    end else begin
      logic [7:0] n;
      n = pop_out;
      if (u_if.fp_rsp_valid) n[u_if.fp_rsp.hart] = 1'b0;
      if (u_if.fp_req_valid && u_if.fp_req_ready && !u_if.fp_req.write &&
          u_if.fp_req.addr[10:2] == idscp_regmap_pkg::FP_CTQ_POP[10:2])
        n[u_if.fp_req.hart] = 1'b1;
      pop_out <= n;
    end
  end
  // A waiting slot blocks another hart's request only in the cycle after a ready slot was passed
  // over: a request is held back when its own hart has a pop outstanding or in such a cycle.
  a_fp_wait_own_hart_only :
  assert property (@(posedge u_if.clk) disable iff (!u_if.rst_n)
                   (u_if.fp_req_valid && !u_if.fp_req_ready) |->
                   (pop_out[u_if.fp_req.hart] || u_if.fp_hold_exp));
  // While some hart's pop is outstanding, a request of a hart without one is accepted at once,
  // except in a cycle after a passed-over slot.
  a_fp_other_hart_accepted :
  assert property (@(posedge u_if.clk) disable iff (!u_if.rst_n)
                   (u_if.fp_req_valid && pop_out != '0 && !pop_out[u_if.fp_req.hart] &&
                    !u_if.fp_hold_exp) |-> u_if.fp_req_ready);
  // In a cycle after a passed-over slot every request is held.
  a_fp_hold_all :
  assert property (@(posedge u_if.clk) disable iff (!u_if.rst_n)
                   u_if.fp_hold_exp |-> !u_if.fp_req_ready);
  // A request of a hart without a pop outstanding is held at most one cycle.
  a_fp_held_one_cycle :
  assert property (@(posedge u_if.clk) disable iff (!u_if.rst_n)
                   (u_if.fp_req_valid && !u_if.fp_req_ready && !pop_out[u_if.fp_req.hart]) |=>
                   u_if.fp_req_ready);
  // Every fast-page response names a hart 1..N.
  a_fp_rsp_hart :
  assert property (@(posedge u_if.clk) disable iff (!u_if.rst_n)
                   u_if.fp_rsp_valid |-> (u_if.fp_rsp.hart >= 1 && u_if.fp_rsp.hart <= N) ||
                   u_if.fp_rsp.error);
  // The bench's hit-path requester commits only available pops of existing harts.
  a_pop_hart_exists :
  assert property (@(posedge u_if.clk) disable iff (!u_if.rst_n)
                   u_if.pop_valid |-> (u_if.pop_hart >= 1 && u_if.pop_hart <= N));
  a_pop_available :
  assert property (@(posedge u_if.clk) disable iff (!u_if.rst_n)
                   u_if.pop_valid |-> u_if.peek[u_if.pop_hart-1].avail[0]);
  // avail[1] implies avail[0]; available words only for a destination.
  for (genvar h = 0; h < N; h++) begin : g_peek
    a_avail_order :
    assert property (@(posedge u_if.clk) disable iff (!u_if.rst_n)
                     u_if.peek[h].avail[1] |-> u_if.peek[h].avail[0]);
    a_avail_dest :
    assert property (@(posedge u_if.clk) disable iff (!u_if.rst_n)
                     u_if.peek[h].avail[0] |-> u_if.peek[h].dest);
  end
  a_outputs_known :
  assert property (@(posedge u_if.clk) disable iff (!u_if.rst_n) !$isunknown(
      {
        u_if.rb_rsp_valid,
        u_if.fp_rsp_valid,
        u_if.fp_req_ready,
        u_if.hb_set,
        u_if.handover_irq,
        u_if.done_irq,
        u_if.err.valid
      }
  ));

  // ------------------------------------------------------------------------------ test
  localparam string Categories[24] = '{
      "transfer_words",
      "passed_over_wait",
      "passed_over_bound",
      "passed_over_held",
      "bench_fp_busy",
      "rb_rsp_valid",
      "rb_rsp_error",
      "rb_rsp_rdata",
      "rb_ready",
      "fp_rsp_valid",
      "fp_rsp_hart",
      "fp_rsp_error",
      "fp_rsp_rdata",
      "fp_rsp_rdata_error",
      "fp_ready",
      "hb_set",
      "handover_irq",
      "peek_dest",
      "peek_avail",
      "peek_word",
      "hit_pop_data",
      "done_irq",
      "err_valid",
      "err_fields"
  };
  localparam string CoverPoints[42] = '{
      "fp_status_meets_abort",
      "push_full_refused",
      "push_full_meets_pop",
      "push_full_overflow_set",
      "push_retried",
      "cmd_clears_overflow",
      "abort_clears_overflow",
      "config_keeps_overflow",
      "push_error",
      "config_while_active",
      "abort_mid_broadcast",
      "hit_pop_back_to_back",
      "hit_commit_meets_abort",
      "lsu_w_pop_dropped_by_abort",
      "fp_pop_takes",
      "fp_waiting_pop_takes",
      "fp_pop_waits",
      "fp_pop_error",
      "fp_pop_exhausted",
      "fp_pop_exhausted_shared",
      "fp_wait_meets_commit",
      "fp_new_pop_meets_commit",
      "fp_request_beside_waiting_pop",
      "fp_slots_two_waiting",
      "fp_slots_all_waiting",
      "fp_slots_round_robin",
      "fp_slot_behind_new",
      "fp_requests_held",
      "fp_held_bad_hart",
      "fp_passed_over_answered",
      "fp_slot_error_kept",
      "fp_response_out_of_order",
      "cancel_waiting_pop",
      "cancel_new_pop",
      "abort_waiting_pop",
      "abort_new_pop",
      "fp_status",
      "fp_heartbeat",
      "fp_bad_request",
      "reset_under_traffic",
      "upset_event",
      "progress_transfer_done"
  };

  initial begin
    idscp_ctq_checks chk;
    idscp_ctq_bench  bench;
    idscp_ctq_test   test;
    chk = new("ctq");
    foreach (Categories[i]) chk.require_category(Categories[i]);
    foreach (CoverPoints[i]) chk.require_cover(CoverPoints[i]);
    bench = new(u_if, chk);
    test  = new(bench, chk);
    test.run();
    chk.check(n_injected == bench.n_upsets, "upsets", $sformatf(
              "%0d upsets requested, %0d injected", bench.n_upsets, n_injected));
    test.finish();
    $finish;
  end

endmodule
