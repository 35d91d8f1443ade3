// idscp_ctq_test: directed phases and random transfers of the CTQ bench (see tb_ctq.sv for the
// list and for the readings of the chapter this test takes). Phases only produce stimulus and
// set the requester knobs of the bench; the bench compares every cycle with the model.
class idscp_ctq_test extends idscp_test;

  localparam idscp_pkg::addr_t Base = idscp_regmap_pkg::CtqBase;
  localparam int unsigned BlockBytes = 4096;
  localparam int unsigned TransferTimeout = 20_000;  // cycles of one transfer at most
  localparam int unsigned RandomTransfers = 220;
  localparam int unsigned UpsetTransfers = 60;
  localparam int unsigned ResetOneIn = 12;  // a reset inside about one transfer in so many
  localparam int unsigned CountW = 16;
  localparam int unsigned CountLo = idscp_ref_ctq::CfgCountLo;
  localparam int unsigned BcastBit = idscp_ref_ctq::CfgBcast;

  idscp_ctq_bench b;
  idscp_ctq_checks chk;
  int unsigned e;  // queue entries
  logic [7:0] all_harts;

  function new(idscp_ctq_bench b, idscp_ctq_checks chk);
    super.new("ctq_test");
    this.b = b;
    this.chk = chk;
    e = b.m.entries;
    all_harts = 8'(((1 << N) - 1) << 1);
  endfunction

  // ------------------------------------------------------------------------------ utilities
  function void q_rb(logic [11:0] off, bit write, logic [31:0] wdata = '0, logic [3:0] strb = 4'hF,
                     int unsigned gap = 0);
    idscp_ctq_bench::rb_item_t it;
    it.req = '{
        master: idscp_pkg::RB_MST_CC,
        hart: '0,
        addr: Base + off,
        write: write,
        strb: strb,
        wdata: wdata
    };
    it.gap = gap;
    b.rb_q.push_back(it);
  endfunction

  function logic [31:0] cfg_word(logic [7:0] mask, int unsigned count, bit bcast);
    logic [31:0] v;
    v = '0;
    v[7:0] = mask;
    v[CountLo+:CountW] = CountW'(count);
    v[BcastBit] = bcast;
    return v;
  endfunction

  task drain(int unsigned limit = TransferTimeout);
    int unsigned n;
    n = 0;
    while (!b.rb_idle() && n < limit) begin
      b.step();
      n++;
    end
    chk.check(b.rb_idle(), "progress", $sformatf("register requests not done in %0d cycles", limit
              ));
  endtask

  function bit fp_outstanding();
    if (b.m.any_waiting() || b.fp_cur_valid) return 1'b1;
    foreach (b.fp_busy[i]) if (b.fp_busy[i]) return 1'b1;
    return 1'b0;
  endfunction

  // Steps until the transfer left ACTIVE and the ports are idle; a timeout is a failure.
  task wait_transfer(int unsigned limit = TransferTimeout);
    int unsigned n;
    n = 0;
    while ((b.m.state == idscp_ref_ctq::ST_ACTIVE || !b.rb_idle() || fp_outstanding()) &&
           n < limit) begin
      b.step();
      n++;
    end
    chk.check(n < limit, "progress", $sformatf(
              {
                "transfer not finished in %0d cycles (phase %s, state %s, to push %0d, ",
                "level %0d, %s)"
              },
              limit,
              b.phase,
              b.m.state.name(),
              b.m.to_push,
              b.m.level(),
              b.rb_idle() ? "port idle" : "port busy"
              ));
    if (n >= limit) begin
      b.reset(2);
    end
  endtask

  function void knobs_default();
    foreach (b.pop_rate[i]) b.pop_rate[i] = 60;
    b.fp_rate = 25;
    b.fp_pop_pct = 70;
    b.fp_status_pct = 15;
    b.fp_hb_pct = 10;
    b.fp_avail_ok = 1'b0;
    b.fp_hart_gap = 2;
    b.retry_refused = 1'b1;
    b.idle_pop_pct = 5;
    b.cancel_pm = 0;
  endfunction

  function void knobs_random();
    foreach (b.pop_rate[i])
    b.pop_rate[i] = $urandom_range(3) == 0 ? $urandom_range(5, 20) : $urandom_range(30, 100);
    b.fp_rate = $urandom_range(5, 80);
    b.fp_pop_pct = $urandom_range(40, 90);
    b.fp_status_pct = $urandom_range(5, 20);
    b.fp_hb_pct = $urandom_range(5, 15);
    b.fp_avail_ok = $urandom_range(1);
    b.fp_hart_gap = $urandom_range(1, 4);
    b.idle_pop_pct = $urandom_range(2, 15);
    b.cancel_pm = $urandom_range(2) == 0 ? $urandom_range(5, 40) : 0;
  endfunction

  // ------------------------------------------------------------------------------ phases
  task phase_reset_values();
    b.phase   = "reset_values";
    b.fp_rate = 0;
    foreach (b.pop_rate[i]) b.pop_rate[i] = 0;
    for (int unsigned off = 0; off < BlockBytes; off += (off < 64 ? 4 : 60)) q_rb(12'(off), 1'b0);
    q_rb(12'h001, 1'b0);  // byte address of CONFIG
    q_rb(12'h00E, 1'b0);  // halfword address of STATUS
    q_rb(idscp_regmap_pkg::CTQ_STATUS, 1'b1, 32'hFFFF_FFFF);  // ignored, no error
    q_rb(idscp_regmap_pkg::CTQ_PUSH, 1'b1, 32'h1234);  // IDLE: error
    q_rb(idscp_regmap_pkg::CTQ_CMD, 1'b1, 32'h2);  // acknowledge in IDLE: no effect
    for (int unsigned off = 16; off < BlockBytes; off += 252) q_rb(12'(off), 1'b1, $urandom());
    q_rb(idscp_regmap_pkg::CTQ_STATUS, 1'b0);
    drain();
    // Fast-page requests of every kind while IDLE.
    b.fp_rate = 100;
    b.idle_pop_pct = 100;
    b.idle(200);
    b.fp_rate = 0;
    b.idle(4);
  endtask

  task phase_config_rules();
    b.phase = "config_rules";
    knobs_default();
    q_rb(idscp_regmap_pkg::CTQ_CONFIG, 1'b1, cfg_word(8'h00, 4, 1));  // mask 0
    q_rb(idscp_regmap_pkg::CTQ_CONFIG, 1'b1, cfg_word(8'h03, 4, 1));  // control core bit
    if (N < 7) q_rb(idscp_regmap_pkg::CTQ_CONFIG, 1'b1, cfg_word(8'(1 << (N + 1)), 4, 1));
    q_rb(idscp_regmap_pkg::CTQ_CONFIG, 1'b0);
    q_rb(idscp_regmap_pkg::CTQ_CONFIG, 1'b1, cfg_word(all_harts, 0, 1) | 32'h7F00_0000);
    q_rb(idscp_regmap_pkg::CTQ_STATUS, 1'b0);  // DONE
    q_rb(idscp_regmap_pkg::CTQ_CONFIG, 1'b0);  // [30:24] read 0
    q_rb(idscp_regmap_pkg::CTQ_CMD, 1'b1, 32'h2, 4'h2);  // no strobe 0: no effect
    q_rb(idscp_regmap_pkg::CTQ_CMD, 1'b1, 32'h2);  // acknowledge: IDLE
    q_rb(idscp_regmap_pkg::CTQ_STATUS, 1'b0);
    // Partial strobes: count byte 1 only, then mask and broadcast.
    q_rb(idscp_regmap_pkg::CTQ_CONFIG, 1'b1, cfg_word(8'h00, 3, 0), 4'h2);  // mask stays 0: error
    q_rb(idscp_regmap_pkg::CTQ_CONFIG, 1'b1, cfg_word(8'h02, 0, 0), 4'h1);  // count 0 kept: DONE
    q_rb(idscp_regmap_pkg::CTQ_CONFIG, 1'b1, cfg_word(8'h02, 3, 0), 4'h2);  // from DONE: ACTIVE
    q_rb(idscp_regmap_pkg::CTQ_CONFIG, 1'b1, cfg_word(all_harts, 3, 1));  // ACTIVE: error
    q_rb(idscp_regmap_pkg::CTQ_CONFIG, 1'b0);
    q_rb(idscp_regmap_pkg::CTQ_CMD, 1'b1, 32'h3);  // both: abort wins
    q_rb(idscp_regmap_pkg::CTQ_STATUS, 1'b0);
    q_rb(idscp_regmap_pkg::CTQ_CONFIG, 1'b0);  // keeps the aborted transfer's value
    q_rb(idscp_regmap_pkg::CTQ_PUSH, 1'b1, 32'h55);  // ABORTED: error
    drain();
    b.idle(20);
  endtask

  // One transfer: CONFIG, pushes with random gaps and strobes, optional extra pushes past the
  // count, optional abort after abort_after pushes, then the wait for its end.
  task transfer(logic [7:0] mask, int unsigned count, bit bcast, int unsigned max_gap,
                int abort_after = -1, bit extra = 0, bit reads = 1);
    q_rb(idscp_regmap_pkg::CTQ_CONFIG, 1'b1, cfg_word(mask, count, bcast), 4'hF, $urandom_range(
         max_gap));
    for (int unsigned i = 0; i < count; i++) begin
      if (abort_after >= 0 && i == abort_after) break;
      q_rb(idscp_regmap_pkg::CTQ_PUSH, 1'b1, $urandom(), $urandom_range(7
           ) == 0 ? 4'($urandom()) : 4'hF, $urandom_range(max_gap));
      if (reads && $urandom_range(9) == 0) begin
        q_rb($urandom_range(1) ? idscp_regmap_pkg::CTQ_STATUS : idscp_regmap_pkg::CTQ_CONFIG, 1'b0,
             '0, 4'hF, $urandom_range(max_gap));
      end
      if ($urandom_range(150) == 0) q_rb(12'(4 * $urandom_range(4, 1023)), $urandom_range(1));
      if (i + 1 < count && $urandom_range(100) == 0) begin
        q_rb(idscp_regmap_pkg::CTQ_CONFIG, 1'b1, cfg_word(mask, count, bcast));  // while ACTIVE
      end
    end
    if (abort_after >= 0) begin
      q_rb(idscp_regmap_pkg::CTQ_CMD, 1'b1, 32'h1, 4'h1, $urandom_range(max_gap));
    end
    if (extra) q_rb(idscp_regmap_pkg::CTQ_PUSH, 1'b1, $urandom());
    wait_transfer();
    check_words();
    q_rb(idscp_regmap_pkg::CTQ_STATUS, 1'b0);
    if ($urandom_range(1)) q_rb(idscp_regmap_pkg::CTQ_CMD, 1'b1, 32'h2);
    drain();
    b.idle($urandom_range(3));
  endtask

  // A finished transfer: every word of the count was pushed and consumed (no push lost).
  function void check_words();
    int unsigned n;
    if (b.m.state != idscp_ref_ctq::ST_DONE) return;
    n = b.m.word_count();
    chk.check(b.m.words.size() == n, "transfer_words", $sformatf(
              "%0d words pushed of %0d", b.m.words.size(), n));
    if (b.m.bcast()) begin
      for (int unsigned h = 1; h <= N; h++) begin
        if (b.m.config_q[h]) begin
          chk.check(b.m.rd_cnt[h-1] == n, "transfer_words", $sformatf(
                    "hart %0d read %0d words of %0d", h, b.m.rd_cnt[h-1], n));
        end
      end
    end else begin
      chk.check(b.m.taken == n, "transfer_words", $sformatf("%0d words popped of %0d", b.m.taken, n
                ));
    end
  endfunction

  function logic [7:0] rand_mask();
    logic [7:0] mk;
    do mk = 8'($urandom()) & all_harts; while (mk == 0);
    return mk;
  endfunction

  task phase_broadcast();
    b.phase = "broadcast";
    knobs_default();
    // Back-to-back pushes into a full queue, slow harts: refused pushes, presented again.
    foreach (b.pop_rate[i]) b.pop_rate[i] = 10;
    b.fp_rate = 0;
    transfer(all_harts, 3 * e, 1'b1, 0);
    knobs_default();
    for (int i = 0; i < 10; i++) transfer(rand_mask(), $urandom_range(1, 3 * e), 1'b1, 2);
    // Fast-page pops only (hit path off): waiting pops while the queue is empty.
    foreach (b.pop_rate[i]) b.pop_rate[i] = 0;
    b.fp_rate = 90;
    b.fp_avail_ok = 1'b1;
    for (int i = 0; i < 6; i++) transfer(rand_mask(), $urandom_range(1, 2 * e), 1'b1, 12);
    knobs_default();
  endtask

  // Every legal destination mask in both modes.
  task phase_every_mask();
    b.phase = "every_mask";
    for (int unsigned mk = 2; mk <= all_harts; mk += 2) begin
      for (int mode = 0; mode < 2; mode++) begin
        knobs_random();
        if (mode == 0) b.fp_rate = $urandom_range(50, 100);
        transfer(8'(mk), $urandom_range(1, 2 * e), mode[0], $urandom_range(1) ? 0 : 4);
      end
    end
    knobs_default();
  endtask

  task phase_shared();
    b.phase = "shared";
    knobs_default();
    b.fp_rate = 90;
    for (int i = 0; i < 12; i++) begin
      transfer(rand_mask(), $urandom_range(1, 3 * e), 1'b0, i < 6 ? 0 : 10, -1, i % 3 == 0);
    end
    knobs_default();
  endtask

  // Abort of a broadcast after hart 1 consumed half of the context on the hit path.
  task phase_abort_mid_broadcast();
    int unsigned half;
    b.phase = "abort_mid_broadcast";
    for (int variant = 0; variant < 4; variant++) begin
      knobs_default();
      foreach (b.pop_rate[i]) b.pop_rate[i] = 0;
      b.pop_rate[0] = 100;
      b.fp_rate = 0;
      half = e / 2;
      q_rb(idscp_regmap_pkg::CTQ_CONFIG, 1'b1, cfg_word(all_harts, e, 1'b1));
      for (int unsigned i = 0; i < e; i++) q_rb(idscp_regmap_pkg::CTQ_PUSH, 1'b1, $urandom());
      drain();
      while (b.m.rd_cnt[0] < half - (variant == 3 ? 1 : 0)) b.step();
      if (variant < 2) b.pop_rate[0] = 0;  // variant 2, 3: hart 1 keeps popping into the abort
      if (variant == 1) begin
        b.fp_rate = 100;  // a fast-page pop of another hart next to the abort
        b.fp_pop_pct = 100;
      end
      q_rb(idscp_regmap_pkg::CTQ_CMD, 1'b1, 32'h1);
      q_rb(idscp_regmap_pkg::CTQ_STATUS, 1'b0);
      q_rb(idscp_regmap_pkg::CTQ_CONFIG, 1'b0);
      q_rb(idscp_regmap_pkg::CTQ_PUSH, 1'b1, $urandom());
      drain();
      chk.check(b.m.state == idscp_ref_ctq::ST_ABORTED, "abort", "state not ABORTED");
      // Every pop is an error now.
      foreach (b.pop_rate[i]) b.pop_rate[i] = 100;
      b.fp_rate = 100;
      b.fp_pop_pct = 80;
      b.idle_pop_pct = 100;
      b.idle(60);
      knobs_default();
      transfer(all_harts, e + 2, 1'b1, 1);  // the queue works again
    end
    // Abort while a fast-page pop waits on the empty queue.
    knobs_default();
    foreach (b.pop_rate[i]) b.pop_rate[i] = 0;
    b.fp_rate = 100;
    b.fp_pop_pct = 100;
    q_rb(idscp_regmap_pkg::CTQ_CONFIG, 1'b1, cfg_word(all_harts, 4, 1'b1));
    q_rb(idscp_regmap_pkg::CTQ_CMD, 1'b1, 32'h1, 4'hF, 20);
    drain();
    b.idle(20);
    knobs_default();
  endtask

  // A fast-page CTQ_STATUS read or CTQ_POP of a destination hart in the cycle an abort is
  // accepted: the status is that of the cycle (not aborted, the hart's count), the pop an error.
  task phase_fp_meets_abort();
    b.phase = "fp_meets_abort";
    for (int variant = 0; variant < 2; variant++) begin
      knobs_default();
      foreach (b.pop_rate[i]) b.pop_rate[i] = 0;
      b.fp_rate = 0;
      q_rb(idscp_regmap_pkg::CTQ_CONFIG, 1'b1, cfg_word(all_harts, 4, 1'b1));
      for (int unsigned i = 0; i < 3; i++) q_rb(idscp_regmap_pkg::CTQ_PUSH, 1'b1, $urandom());
      drain();
      b.idle(2);
      q_rb(idscp_regmap_pkg::CTQ_CMD, 1'b1, 32'h1);  // presented in the next cycle
      b.fp_q.push_back('{master: idscp_pkg::RB_MST_CMP, hart: 3'd1,
                       addr:
                       idscp_pkg::FastPageBase
                       | (
                       variant == 0 ? idscp_regmap_pkg::FP_CTQ_STATUS : idscp_regmap_pkg::FP_CTQ_POP
                       ),
                       write: 1'b0, strb: 4'hF, wdata: '0});
      b.idle(4);
      b.fp_q.push_back('{master: idscp_pkg::RB_MST_CMP, hart: 3'd1,
                       addr: idscp_pkg::FastPageBase | idscp_regmap_pkg::FP_CTQ_STATUS,
                       write: 1'b0, strb: 4'hF, wdata: '0});
      b.idle(4);
    end
    knobs_default();
  endtask

  function idscp_pkg::rb_req_t fp_req(int unsigned h, logic [10:0] off, bit write = 1'b0);
    return
    '{
        master: idscp_pkg::RB_MST_CMP,
        hart: idscp_pkg::hart_id_t'(h),
        addr: idscp_pkg::FastPageBase | 32'(off),
        write: write,
        strb: 4'hF,
        wdata: '0
    }
    ;
  endfunction

  // The full queue: a push into it is refused (error, not queued, overflow set); CMD bit 2
  // alone, with bit 1 and with bit 0 (abort clears overflow as well); CONFIG keeps overflow; a
  // push in the cycle a hit-path pop frees an entry is still refused (the level of its cycle).
  task phase_full_queue();
    b.phase = "full_queue";
    knobs_default();
    foreach (b.pop_rate[i]) b.pop_rate[i] = 0;
    b.fp_rate = 0;
    b.retry_refused = 1'b0;
    q_rb(idscp_regmap_pkg::CTQ_CONFIG, 1'b1, cfg_word(8'h02, e + 3, 1'b1));
    for (int unsigned i = 0; i < e + 2; i++) q_rb(idscp_regmap_pkg::CTQ_PUSH, 1'b1, $urandom());
    q_rb(idscp_regmap_pkg::CTQ_STATUS, 1'b0);
    q_rb(idscp_regmap_pkg::CTQ_CMD, 1'b1, 32'h4, 4'h2);  // no strobe 0: no effect
    q_rb(idscp_regmap_pkg::CTQ_STATUS, 1'b0);
    q_rb(idscp_regmap_pkg::CTQ_CMD, 1'b1, 32'h4);  // clear overflow
    q_rb(idscp_regmap_pkg::CTQ_STATUS, 1'b0);
    q_rb(idscp_regmap_pkg::CTQ_PUSH, 1'b1, $urandom());  // refused again
    q_rb(idscp_regmap_pkg::CTQ_CMD, 1'b1, 32'h6);  // clear overflow and acknowledge (ACTIVE)
    q_rb(idscp_regmap_pkg::CTQ_STATUS, 1'b0);
    q_rb(idscp_regmap_pkg::CTQ_PUSH, 1'b1, $urandom());
    drain();
    // Hart 1 pops one word on the hit path while the pushes go on back to back.
    b.pop_rate[0] = 100;
    for (int unsigned i = 0; i < 6; i++) q_rb(idscp_regmap_pkg::CTQ_PUSH, 1'b1, $urandom());
    drain();
    b.pop_rate[0] = 0;
    q_rb(idscp_regmap_pkg::CTQ_STATUS, 1'b0);
    q_rb(idscp_regmap_pkg::CTQ_CMD, 1'b1, 32'h5);  // abort and clear
    q_rb(idscp_regmap_pkg::CTQ_STATUS, 1'b0);
    drain();
    // Overflow set, then an abort alone clears it; set again and kept by a CONFIG.
    for (int unsigned k = 0; k < 2; k++) begin
      q_rb(idscp_regmap_pkg::CTQ_CONFIG, 1'b1, cfg_word(8'h02, e + 1, 1'b1));
      for (int unsigned i = 0; i < e + 1; i++) q_rb(idscp_regmap_pkg::CTQ_PUSH, 1'b1, $urandom());
      q_rb(idscp_regmap_pkg::CTQ_CMD, 1'b1, k == 0 ? 32'h1 : 32'h0);
      q_rb(idscp_regmap_pkg::CTQ_STATUS, 1'b0);
      drain();
    end
    q_rb(idscp_regmap_pkg::CTQ_CMD, 1'b1, 32'h1);
    q_rb(idscp_regmap_pkg::CTQ_CONFIG, 1'b1, cfg_word(all_harts, 2, 1'b1));
    q_rb(idscp_regmap_pkg::CTQ_STATUS, 1'b0);
    drain();
    knobs_default();
    transfer(all_harts, 2, 1'b1, 0);
  endtask

  // Per-hart waiting slots: every hart pops on its empty view (fast-page bus), words arrive one
  // at a time (answers in round-robin order), other harts' status and heartbeat requests are
  // served while pops wait; then an abort answers several waiting pops one per cycle, and a
  // cancel turns a waiting pop into an error kept after the cancel falls.
  task phase_waiting_slots();
    b.phase = "waiting_slots";
    for (int mode = 0; mode < 2; mode++) begin
      knobs_default();
      foreach (b.pop_rate[i]) b.pop_rate[i] = 0;
      b.fp_rate = 0;
      q_rb(idscp_regmap_pkg::CTQ_CONFIG, 1'b1, cfg_word(all_harts, 3 * N, mode[0]));
      drain();
      for (int unsigned h = 1; h <= N; h++)
      b.fp_q.push_back(fp_req(h, idscp_regmap_pkg::FP_CTQ_POP));
      b.idle(N + 3);
      for (int unsigned h = 1; h <= N; h++) begin
        b.fp_q.push_back(fp_req(h % N + 1, idscp_regmap_pkg::FP_CTQ_STATUS));
      end
      b.idle(2);
      for (int unsigned i = 0; i < 3 * N; i++) begin
        q_rb(idscp_regmap_pkg::CTQ_PUSH, 1'b1, $urandom(), 4'hF, 2);
      end
      // Pops go on while the words come: random fast-page traffic, available words too.
      b.fp_rate = 100;
      b.fp_pop_pct = 80;
      b.fp_avail_ok = 1'b1;
      wait_transfer();
      check_words();
      knobs_default();
    end
    // Abort with every hart waiting.
    foreach (b.pop_rate[i]) b.pop_rate[i] = 0;
    b.fp_rate = 0;
    q_rb(idscp_regmap_pkg::CTQ_CONFIG, 1'b1, cfg_word(all_harts, 4, 1'b1));
    drain();
    for (int unsigned h = 1; h <= N; h++) b.fp_q.push_back(fp_req(h, idscp_regmap_pkg::FP_CTQ_POP));
    b.idle(N + 3);
    q_rb(idscp_regmap_pkg::CTQ_CMD, 1'b1, 32'h1);
    q_rb(idscp_regmap_pkg::CTQ_CONFIG, 1'b1, cfg_word(all_harts, 4, 1'b1));  // error slots kept
    drain();
    b.idle(N + 4);
    // Cancel of a waiting pop, released before its answer.
    q_rb(idscp_regmap_pkg::CTQ_CMD, 1'b1, 32'h1);
    q_rb(idscp_regmap_pkg::CTQ_CONFIG, 1'b1, cfg_word(all_harts, 2, 1'b0));
    drain();
    for (int unsigned h = 1; h <= N; h++) b.fp_q.push_back(fp_req(h, idscp_regmap_pkg::FP_CTQ_POP));
    b.idle(N + 3);
    b.cancel_pm = 1000;
    b.idle(1);
    b.cancel_pm = 0;
    b.idle(8);
    q_rb(idscp_regmap_pkg::CTQ_PUSH, 1'b1, $urandom());
    q_rb(idscp_regmap_pkg::CTQ_PUSH, 1'b1, $urandom());
    b.fp_rate = 60;
    wait_transfer();
    knobs_default();
    b.idle(10);
  endtask

  // Background fast-page traffic of the passed-over phase: when the bus is free, a CTQ_STATUS
  // read or a HEARTBEAT write of the next hart of 2..N, or an erroneous request of hart 0, so that
  // a request is on the bus in every cycle in which hart 1 presents none. Steps one cycle and
  // checks that no request is held more than one cycle (held: the request presented in the cycle
  // is still on the bus after it; every hart in this phase has at most the one pop of hart 1
  // outstanding, and hart 1 presents its next pop only after its answer).
  int unsigned po_next;  // next background requester, 0 = hart 0
  int unsigned po_held;  // cycles the request on the bus has been held

  task passed_over_step();
    if (!b.fp_cur_valid && b.fp_q.size() == 0) begin
      int unsigned h;
      h = po_next;
      po_next = po_next >= N ? 0 : (po_next == 0 ? 2 : po_next + 1);
      if (h == 0) b.fp_q.push_back(fp_req(0, idscp_regmap_pkg::FP_CTQ_STATUS));
      else if ($urandom_range(1)) b.fp_q.push_back(fp_req(h, idscp_regmap_pkg::FP_CTQ_STATUS));
      else b.fp_q.push_back(fp_req(h, idscp_regmap_pkg::FP_HEARTBEAT, 1'b1));
    end
    b.step();
    if (b.fp_cur_valid) po_held++;
    else po_held = 0;
    chk.check(po_held <= 1, "passed_over_held", $sformatf(
              "fast-page request of hart %0d held %0d cycles, cycle %0d phase %s",
              b.fp_cur.hart,
              po_held,
              b.cycle - 1,
              b.phase
              ));
  endtask

  // Passed-over slot (fast-page responder): hart 1's pop waits on its empty view while the other
  // harts and hart 0 send a fast-page request in every cycle; each word is pushed in a cycle p
  // with hart 1's pop waiting, its slot is ready from p + 1, passed over at most once (the
  // response register answers another hart's request in p + 1, then every request is held in
  // p + 2 and the slot is answered), so hart 1's response is on fp_rsp_o by p + 3. No request is
  // held more than one cycle. Shared stream, then broadcast (the other harts drain it afterwards
  // on the hit path).
  task phase_passed_over();
    int unsigned count;
    b.phase = "passed_over";
    count   = e < 6 ? e : 6;
    po_next = 2;
    po_held = 0;
    for (int mode = 0; mode < 2; mode++) begin
      knobs_default();
      foreach (b.pop_rate[i]) b.pop_rate[i] = 0;
      b.fp_rate = 0;
      b.fp_hart_gap = 0;
      q_rb(idscp_regmap_pkg::CTQ_CONFIG, 1'b1, cfg_word(all_harts, count, mode[0]));
      drain();
      for (int unsigned i = 0; i < count; i++) begin
        int unsigned n;
        int unsigned p;
        bit answered;
        // Hart 1's pop, behind the background request already on the bus.
        b.fp_q.push_back(fp_req(1, idscp_regmap_pkg::FP_CTQ_POP));
        n = 0;
        while (b.m.slot[0] != idscp_ref_ctq::SLOT_WAIT && n < 20) begin
          passed_over_step();
          n++;
        end
        chk.check(b.m.slot[0] == idscp_ref_ctq::SLOT_WAIT, "passed_over_wait", $sformatf(
                  "hart 1's pop on an empty view does not wait, cycle %0d", b.cycle));
        repeat ($urandom_range(3)) passed_over_step();
        q_rb(idscp_regmap_pkg::CTQ_PUSH, 1'b1, $urandom());
        p = b.cycle;  // the PUSH is accepted in this cycle (the port is idle, ready is 1)
        answered = 1'b0;
        n = 0;
        while (!answered && n < 20) begin
          passed_over_step();
          n++;
          answered = b.vif.fp_rsp_valid === 1'b1 && b.vif.fp_rsp.hart == 1;
          if (answered) begin
            // Passed over in p + 1 for another hart's request, answered in the held cycle.
            if (b.cycle - 1 == p + 3) chk.hit("fp_passed_over_answered");
            chk.check(b.cycle - 1 <= p + 3, "passed_over_bound", $sformatf(
                      "hart 1's pop answered in cycle %0d, the word pushed in %0d (bound %0d)",
                      b.cycle - 1,
                      p,
                      p + 3
                      ));
            chk.check(b.vif.fp_rsp.error === 1'b0, "passed_over_bound", $sformatf(
                      "hart 1's pop answered with an error in cycle %0d", b.cycle - 1));
          end
        end
        chk.check(answered, "passed_over_bound", $sformatf(
                  "hart 1's pop not answered in %0d cycles after the PUSH of cycle %0d", n, p));
      end
      // Let the background request on the bus finish, then drain the transfer.
      while (b.fp_cur_valid) passed_over_step();
      knobs_default();
      b.fp_rate = 0;
      wait_transfer();
      knobs_default();
      b.idle(4);
    end
  endtask

  // Random transfers of every mask, count and mode, with cancels and resets under traffic.
  task phase_random(int unsigned transfers, bit upsets);
    b.phase = upsets ? "upsets" : "random";
    for (int unsigned t = 0; t < transfers; t++) begin
      logic [7:0] mk;
      int unsigned count;
      int abort_after;
      knobs_random();
      if (upsets) b.upset_pm = $urandom_range(20, 200);
      mk = $urandom_range(15) == 0 ? 8'($urandom()) : rand_mask();
      count = $urandom_range(5) == 0 ? $urandom_range(0, 2) : $urandom_range(1, 4 * e);
      abort_after = $urandom_range(9) == 0 ? $urandom_range(count) : -1;
      if ($urandom_range(ResetOneIn - 1) == 0) begin
        int unsigned at;
        at = $urandom_range(1, 200);
        transfer_until_reset(mk, count, $urandom_range(1), at);
      end else begin
        transfer(mk, count, $urandom_range(1), $urandom_range(1) ? 0 : $urandom_range(1, 8),
                 abort_after, $urandom_range(5) == 0);
      end
    end
    b.upset_pm = 0;
    b.idle(10);
  endtask

  task transfer_until_reset(logic [7:0] mk, int unsigned count, bit bcast, int unsigned at);
    q_rb(idscp_regmap_pkg::CTQ_CONFIG, 1'b1, cfg_word(mk, count, bcast));
    for (int unsigned i = 0; i < count; i++) begin
      q_rb(idscp_regmap_pkg::CTQ_PUSH, 1'b1, $urandom(), 4'hF, $urandom_range(2));
    end
    b.idle(at);
    b.reset($urandom_range(1, 3));
    b.idle(3);
  endtask

  virtual task run();
    b.drive_idle();
    b.reset(3);
    phase_reset_values();
    phase_config_rules();
    phase_full_queue();
    phase_waiting_slots();
    phase_passed_over();
    phase_broadcast();
    phase_shared();
    phase_every_mask();
    phase_abort_mid_broadcast();
    phase_fp_meets_abort();
    phase_random(RandomTransfers, 1'b0);
    phase_random(UpsetTransfers, 1'b1);
    b.phase = "end";
    knobs_default();
    b.idle(10);
  endtask

  virtual function void report();
    idscp_report::info(name, $sformatf(
                       {
                         "%0d cycles, %0d pushes, %0d hit-path pops, %0d fast-page pops, ",
                         "%0d upsets, %0d resets"
                       },
                       b.cycle,
                       b.m.n_pushes,
                       b.n_hit_pops,
                       b.n_fp_pops,
                       b.n_upsets,
                       b.n_resets
                       ));
    chk.report();
  endfunction

endclass
