// tb_ic_check: check walk of the instruction cache idscp_ic_top, written from the I-cache chapter
// (Check walk, Lookup, Misses and refills, Error injection). One compute hart fetches blocks; the
// memory responder answers every refill with four beats, critical doubleword first, from a
// memory whose every doubleword is a function of its address (as in tb_ic_parity).
// Errors are planted where no lookup looks: a refill with an armed injection control whose hart
// changes its epoch before the refill completes, so the line is written and made valid but the
// hart gets no refill_done pulse and never looks the block up again.
// Checks of every walk, the walk started by a one-cycle check_i in cycle c0:
// * check_busy_o high from c0 through the cycle of the last check, low in the next cycle;
//   req_ready_o low from c0 + 1 through the last read; Sets * 4 reads, one per cycle except in
//   the cycles of refill beat writes (a beat presented in cycle n is written in n + 1);
// * one err_o event per read that finds an error on a valid way, one cycle after the check (read
//   of index i in cycle r_i, event in r_i + 2): src ERR_SRC_IC, sev SEV_CORRECTED, hart 0, addr
//   {stored tag of the lowest failing way, set, doubleword, 0}, syndrome[0] tag parity,
//   syndrome[2:1] data parity groups, syndrome[3] errors in way 1 only, syndrome[4] 1, others 0;
//   no other event;
// * afterwards a line with an error misses once and is refetched (one AXI read); every clean line
//   hits without a read.
// Phases: clean lines only (no event); planted errors (data bit in the lower and in the upper
// group, tag bit 0, tag parity bit; with two ways, errors in both ways of one set at the same
// doubleword: one event, syndrome[3] 0, and a tag error in way 1 alone: syndrome[3] 1); a walk
// started while a refill is in flight and a hart's lookup waits, with a second check_i during the
// walk (ignored); an invalidation during the walk before it reaches a planted error (no event).
`include "idscp_tb_cfg.svh"

module tb_ic_check;

  import idscp_pkg::*;
  import idscp_cmp_pkg::*;

  localparam idscp_cfg_pkg::cfg_t Cfg = `IDSCP_TB_CFG;
  localparam int unsigned N = Cfg.num_cmp_harts;
  localparam int unsigned Ways = Cfg.ic_ways;
  localparam int unsigned Sets = Cfg.ic_bytes / (32 * Ways);
  localparam int unsigned SetW = $clog2(Sets);
  localparam int unsigned TagW = 32 - 5 - SetW;
  localparam int unsigned Depth = Sets * 4;  // reads of one walk
  localparam int unsigned WaySpan = Sets * 32;  // address distance of two lines of one set
  localparam int unsigned MemLatency = 6;  // cycles from the request handshake to the first beat
  localparam int unsigned FetchLimit = 400;  // cycles a fetch may take
  localparam int unsigned WalkLimit = 4 * Depth;  // cycles a walk may take
  localparam addr_t CodeBase = 32'h1000_0000;

  // ------------------------------------------------------------------------------------------
  // Clock, reset and DUT
  // ------------------------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  initial clk = 1'b0;
  always #5 clk = ~clk;

  logic               req_valid;
  logic               req_ready;
  ic_req_t            req;
  logic               rsp_valid;
  ic_rsp_t            rsp;
  logic       [N-1:0] refill_done;
  logic               invalidate;
  logic               invalidate_busy;
  logic               enable;
  epoch_t     [N-1:0] epoch;
  logic               check;
  logic               check_busy;
  logic               mem_req_valid;
  logic               mem_req_ready;
  mem_req_t           mem_req;
  logic               mem_rsp_valid;
  mem_rsp_t           mem_rsp;
  err_event_t         err_ev;
  inj_ctrl_t          inj_data;
  inj_ctrl_t          inj_tag;
  logic               inj_data_done;
  logic               inj_tag_done;

  idscp_ic_top #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .req_valid_i      (req_valid),
      .req_ready_o      (req_ready),
      .req_i            (req),
      .rsp_valid_o      (rsp_valid),
      .rsp_o            (rsp),
      .refill_done_o    (refill_done),
      .invalidate_i     (invalidate),
      .invalidate_busy_o(invalidate_busy),
      .enable_i         (enable),
      .epoch_i          (epoch),
      .check_i          (check),
      .check_busy_o     (check_busy),
      .mem_req_valid_o  (mem_req_valid),
      .mem_req_ready_i  (mem_req_ready),
      .mem_req_o        (mem_req),
      .mem_rsp_valid_i  (mem_rsp_valid),
      .mem_rsp_i        (mem_rsp),
      .err_o            (err_ev),
      .inj_data_i       (inj_data),
      .inj_tag_i        (inj_tag),
      .inj_data_done_o  (inj_data_done),
      .inj_tag_done_o   (inj_tag_done)
  );

  // ------------------------------------------------------------------------------------------
  // State, reporting
  // ------------------------------------------------------------------------------------------
  longint cyc;
  int unsigned n_err;
  string first_err;
  int unsigned n_checks;
  int unsigned n_walks;

  mem_rsp_t beat_q[$];
  longint beat_t[$];
  longint beat_wr[$];  // cycles in which a refill beat is written (presented cycle + 1)
  int unsigned reads_of[addr_t];  // AXI reads per line address
  int unsigned n_reads;

  err_event_t ev_log[$];
  longint ev_cyc[$];
  bit done_seen[N];
  int unsigned data_done_cnt;
  int unsigned tag_done_cnt;
  bit clr_data;
  bit clr_tag;

  // Expected events of a walk: walk index of the read that finds the error, event fields.
  typedef struct {
    int unsigned idx;
    err_event_t  ev;
  } exp_ev_t;

  function automatic void fail(string id, string msg);
    n_err++;
    if (first_err == "") first_err = {id, ": ", msg};
    if (n_err <= 40) $display("[%0d] ERROR %s: %s", cyc, id, msg);
  endfunction

  function automatic void check_that(bit ok, string id, string msg);
    n_checks++;
    if (!ok) fail(id, msg);
  endfunction

  function automatic void info(string msg);
    $display("[%0d] %s", cyc, msg);
  endfunction

  function automatic addr_t line_of(addr_t a);
    return {a[31:5], 5'b00000};
  endfunction

  function automatic int unsigned set_of(addr_t a);
    return (a >> 5) % Sets;
  endfunction

  // Memory contents: every doubleword a function of its address.
  function automatic dword_t mem_dw(addr_t a);
    logic [31:0] lo;
    logic [31:0] hi;
    lo = ({a[31:3], 3'b000} * 32'h9e37_79b1) ^ 32'h0bad_c0de;
    hi = ({a[31:3], 3'b100} * 32'h85eb_ca6b) ^ 32'h1357_9bdf;
    return {hi, lo};
  endfunction

  function automatic string ev_s(err_event_t e);
    return $sformatf(
        "{src %0d sev %s hart %0d addr %08h syn %04h}",
        e.src,
        e.sev.name(),
        e.hart,
        e.addr,
        e.syndrome
    );
  endfunction

  // ------------------------------------------------------------------------------------------
  // Cycle step (as tb_ic_parity): the injection controls clear after their done pulse; then,
  // with the outputs of the new cycle settled, the monitors sample and the memory responder
  // drives the cycle.
  // ------------------------------------------------------------------------------------------
  function automatic void mem_accept(mem_req_t r);
    addr_t l;
    int unsigned crit;
    longint t;
    mem_rsp_t b;
    l = line_of(r.addr);
    crit = r.addr[4:3];
    n_reads++;
    if (!reads_of.exists(l)) reads_of[l] = 0;
    reads_of[l]++;
    check_that((r.src == MEM_SRC_IC) && !r.write && r.burst && (r.size == 3), "mem-req", $sformatf(
               "refill request src %0d addr %08h", r.src, r.addr));
    t = (beat_t.size() != 0) ? beat_t[$] + 1 : 0;
    if (t < cyc + MemLatency) t = cyc + MemLatency;
    for (int i = 0; i < 4; i++) begin
      b = '0;
      b.src = MEM_SRC_IC;
      b.hart = r.hart;
      b.epoch = r.epoch;
      b.tag = r.tag;
      b.rdata = mem_dw(l + 8 * ((crit + i) % 4));
      b.last = (i == 3);
      beat_q.push_back(b);
      beat_t.push_back(t + i);
    end
  endfunction

  task automatic step();
    @(posedge clk);
    cyc++;
    #1;
    if (clr_data) inj_data.armed = 1'b0;
    if (clr_tag) inj_tag.armed = 1'b0;
    clr_data = 0;
    clr_tag  = 0;
    #1;
    if (!rst_n) return;
    if (inj_data_done) begin
      data_done_cnt++;
      clr_data = 1;
    end
    if (inj_tag_done) begin
      tag_done_cnt++;
      clr_tag = 1;
    end
    if (err_ev.valid) begin
      ev_log.push_back(err_ev);
      ev_cyc.push_back(cyc);
      info($sformatf("err_o %s", ev_s(err_ev)));
    end
    for (int h = 0; h < N; h++) if (refill_done[h]) done_seen[h] = 1;
    mem_req_ready = 1'b1;
    if (mem_req_valid) mem_accept(mem_req);
    if ((beat_q.size() != 0) && (beat_t[0] <= cyc)) begin
      mem_rsp_valid = 1'b1;
      mem_rsp = beat_q.pop_front();
      void'(beat_t.pop_front());
      beat_wr.push_back(cyc + 1);
    end else begin
      mem_rsp_valid = 1'b0;
      mem_rsp = '0;
    end
  endtask

  task automatic idle(int unsigned n);
    repeat (n) step();
  endtask

  function automatic int unsigned reads(addr_t l);
    return reads_of.exists(l) ? reads_of[l] : 0;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Lookup and fetch (as tb_ic_parity)
  // ------------------------------------------------------------------------------------------
  task automatic lookup(int unsigned hart, addr_t a, output bit hit, output dword_t data,
                        output bit error);
    bit ready_now;
    longint t0;
    t0 = cyc;
    do begin
      ready_now = req_ready;
      req_valid = 1'b1;
      req.hart  = hart_id_t'(hart);
      req.addr  = a;
      req.epoch = epoch[hart-1];
      step();
      if (cyc - t0 > FetchLimit) begin
        fail("lookup", $sformatf("lookup of %08h not accepted", a));
        finish();
      end
    end while (!ready_now);
    req_valid = 1'b0;
    req = '0;
    check_that(rsp_valid, "rsp-valid", $sformatf("no answer after the lookup of %08h", a));
    hit   = rsp.hit;
    data  = rsp.data;
    error = rsp.error;
  endtask

  task automatic fetch(int unsigned hart, addr_t a, output int unsigned misses);
    bit hit;
    bit error;
    dword_t data;
    longint t0;
    misses = 0;
    forever begin
      done_seen[hart-1] = 0;
      lookup(hart, a, hit, data, error);
      if (hit) break;
      misses++;
      if (misses > 3) begin
        fail("fetch", $sformatf("%08h missed %0d times", a, misses));
        return;
      end
      t0 = cyc;
      while (!done_seen[hart-1]) begin
        step();
        if (cyc - t0 > FetchLimit) begin
          fail("refill-done", $sformatf("no refill_done after the miss of %08h", a));
          return;
        end
      end
    end
    check_that(!error && (data == mem_dw(a)), "rsp-data", $sformatf(
               "%08h answered %016h error %0d, memory holds %016h", a, data, error, mem_dw(a)));
  endtask

  // A clean line: fetched (a miss and its refill), then it hits.
  task automatic fill(addr_t l);
    int unsigned misses;
    check_that(reads(l) == 0, "setup", $sformatf("line %08h is not cold", l));
    fetch(1, l, misses);
    check_that(misses == 1, "setup", $sformatf("line %08h: %0d misses, expected 1", l, misses));
  endtask

  // An error planted in the refill of a cold line: the block at l + 8 * dw misses with the
  // injection armed (the first beat written is that doubleword, and it also writes the tag);
  // the hart's epoch changes in the next cycle, so the refill completes into the cache without
  // a refill_done pulse and the block is not looked up again.
  task automatic plant(addr_t l, int unsigned dw, bit arm_tag, int unsigned tag_bit, bit arm_data,
                       int unsigned data_bit);
    bit hit;
    bit error;
    dword_t data;
    int unsigned tdone0;
    int unsigned ddone0;
    int unsigned ev0;
    check_that(reads(l) == 0, "setup", $sformatf("line %08h is not cold", l));
    tdone0 = tag_done_cnt;
    ddone0 = data_done_cnt;
    ev0 = ev_log.size();
    if (arm_tag) begin
      inj_tag = '0;
      inj_tag.armed = 1'b1;
      inj_tag.bit_a = idscp_pkg::InjBitW'(tag_bit);
    end
    if (arm_data) begin
      inj_data = '0;
      inj_data.armed = 1'b1;
      inj_data.bit_a = idscp_pkg::InjBitW'(data_bit);
    end
    done_seen[0] = 0;
    lookup(1, l + 8 * dw, hit, data, error);
    check_that(!hit, "setup", $sformatf("cold block %08h hits", l + 8 * dw));
    epoch[0] = epoch[0] + 1'b1;
    idle(MemLatency + 12);
    check_that(!done_seen[0], "setup", $sformatf("refill_done after the epoch change (line %08h)", l
               ));
    check_that((tag_done_cnt - tdone0 == 32'(arm_tag)) && (data_done_cnt - ddone0 == 32'(arm_data)),
               "setup", $sformatf("line %08h: injection done pulses missing", l));
    check_that(ev_log.size() == ev0, "setup", $sformatf("line %08h: event while planting", l));
  endtask

  // Cycles of the walk reads: from c0 + 1 on, one per cycle without a refill beat write.
  function automatic void walk_reads(longint c0, ref longint rd_cyc[$]);
    longint t;
    bit wr_at[longint];
    foreach (beat_wr[i]) wr_at[beat_wr[i]] = 1'b1;
    rd_cyc.delete();
    t = c0 + 1;
    while (rd_cyc.size() < Depth) begin
      if (!wr_at.exists(t)) rd_cyc.push_back(t);
      t++;
    end
  endfunction

  // One walk: check_i in one cycle (again in cycle c0 + again_at when again_at > 0), optionally
  // invalidate_i in cycle c0 + inv_at, and a lookup of la presented from c0 + 1 (when la_valid);
  // checks busy, ready, the reads and the events against exp.
  task automatic walk(string what, exp_ev_t exp[$], int unsigned again_at, int unsigned inv_at,
                      bit la_valid, addr_t la);
    longint c0;
    longint rd_cyc[$];
    longint busy_end;
    longint acc_cyc;
    longint last_busy;
    bit ready_low[longint];
    bit is_read[longint];
    bit is_write[longint];
    int unsigned ev0;
    bit drove;
    bit ready_prev;
    bit la_hit;
    dword_t la_data;
    info($sformatf("walk: %s", what));
    n_walks++;
    ev0 = ev_log.size();
    c0 = cyc;
    check = 1'b1;
    #1;
    check_that(check_busy, "busy", $sformatf("%s: check_busy_o low in the cycle of check_i", what));
    acc_cyc = -1;
    last_busy = c0;
    drove = 0;
    ready_prev = 0;
    la_hit = 0;
    la_data = '0;
    do begin
      step();
      // A lookup driven in the previous cycle with ready high was accepted at this edge.
      if (drove && ready_prev) acc_cyc = cyc - 1;
      if ((acc_cyc >= 0) && (cyc == acc_cyc + 1)) begin
        check_that(rsp_valid, "walk-lookup", $sformatf("%s: no answer to the waiting lookup", what
                   ));
        la_hit  = rsp.hit;
        la_data = rsp.data;
      end
      check = (again_at != 0) && (cyc == c0 + again_at);
      invalidate = (inv_at != 0) && (cyc == c0 + inv_at);
      if (check_busy) last_busy = cyc;
      if (!req_ready) ready_low[cyc] = 1'b1;
      if (la_valid && (acc_cyc < 0)) begin
        req_valid = 1'b1;
        req.hart = 1;
        req.addr = la;
        req.epoch = epoch[0];
        drove = 1;
        ready_prev = req_ready;
      end else begin
        req_valid = 1'b0;
        req = '0;
        drove = 0;
      end
      if (cyc - c0 > WalkLimit) begin
        fail("walk", $sformatf("%s: check_busy_o still high after %0d cycles", what, WalkLimit));
        break;
      end
    end while (check_busy || (la_valid && ((acc_cyc < 0) || (cyc <= acc_cyc + 1))));
    check = 1'b0;
    invalidate = 1'b0;
    req_valid = 1'b0;
    req = '0;
    idle(4);
    // Reads and busy: the last read rd_cyc[$], its check in the next cycle, busy low after it.
    walk_reads(c0, rd_cyc);
    foreach (rd_cyc[i]) is_read[rd_cyc[i]] = 1'b1;
    foreach (beat_wr[i]) is_write[beat_wr[i]] = 1'b1;
    busy_end = rd_cyc[$] + 1;
    check_that(last_busy == busy_end, "busy", $sformatf(
               "%s: check_busy_o last high in cycle c0 + %0d, expected c0 + %0d",
               what,
               last_busy - c0,
               busy_end - c0
               ));
    foreach (rd_cyc[i]) begin
      if (!ready_low.exists(rd_cyc[i])) begin
        fail("ready", $sformatf(
             "%s: req_ready_o high in the read cycle c0 + %0d", what, rd_cyc[i] - c0));
        break;
      end
    end
    foreach (ready_low[t]) begin
      if (!is_read.exists(t) && !is_write.exists(t)) begin
        fail("ready", $sformatf(
             "%s: req_ready_o low in cycle c0 + %0d, no walk read or beat write", what, t - c0));
        break;
      end
    end
    if (la_valid) begin
      check_that(acc_cyc == rd_cyc[$] + 1, "walk-lookup", $sformatf(
                 "%s: waiting lookup accepted in cycle c0 + %0d, expected c0 + %0d",
                 what,
                 acc_cyc - c0,
                 rd_cyc[$] + 1 - c0
                 ));
      check_that(la_hit && (la_data == mem_dw(la)), "walk-lookup", $sformatf(
                 "%s: waiting lookup of %08h answered hit %0d data %016h", what, la, la_hit, la_data
                 ));
    end
    // Events: exactly exp, in walk order, each two cycles after its read.
    if (ev_log.size() - ev0 != exp.size()) begin
      fail("walk-events", $sformatf(
           "%s: %0d err_o events, expected %0d", what, ev_log.size() - ev0, exp.size()));
    end else begin
      foreach (exp[i]) begin
        check_that(ev_log[ev0+i] == exp[i].ev, "walk-event", $sformatf(
                   "%s: event %s, expected %s", what, ev_s(ev_log[ev0+i]), ev_s(exp[i].ev)));
        check_that(ev_cyc[ev0+i] == rd_cyc[exp[i].idx] + 2, "walk-event-timing", $sformatf(
                   "%s: event %0d in cycle c0 + %0d, read of index %0d in cycle c0 + %0d",
                   what,
                   i,
                   ev_cyc[ev0+i] - c0,
                   exp[i].idx,
                   rd_cyc[exp[i].idx] - c0
                   ));
      end
    end
  endtask

  // Expected walk event.
  function automatic exp_ev_t wev(int unsigned set, int unsigned dw, addr_t stored_line, bit tag,
                                  logic [1:0] data, bit way1_only);
    exp_ev_t e;
    e.idx = set * 4 + dw;
    e.ev = '0;
    e.ev.valid = 1'b1;
    e.ev.src = ERR_SRC_IC;
    e.ev.sev = SEV_CORRECTED;
    e.ev.hart = '0;
    e.ev.addr = line_of(stored_line) + 8 * dw;
    e.ev.syndrome[0] = tag;
    e.ev.syndrome[2:1] = data;
    e.ev.syndrome[3] = way1_only;
    e.ev.syndrome[4] = 1'b1;
    return e;
  endfunction

  // After a walk: each line of bad misses once and is refetched; each line of good hits.
  task automatic after_walk(string what, addr_t good[$], addr_t bad[$]);
    int unsigned misses;
    int unsigned r0;
    int unsigned ev0;
    ev0 = ev_log.size();
    foreach (bad[i]) begin
      r0 = reads(bad[i]);
      fetch(1, bad[i], misses);
      check_that((misses == 1) && (reads(bad[i]) == r0 + 1), "invalidated", $sformatf(
                 "%s: line %08h with an error: %0d misses, %0d reads after the walk",
                 what,
                 bad[i],
                 misses,
                 reads(
                     bad[i]
                 ) - r0
                 ));
    end
    foreach (good[i]) begin
      for (int k = 0; k < 4; k++) begin
        r0 = reads(good[i]);
        fetch(1, good[i] + 8 * k, misses);
        check_that((misses == 0) && (reads(good[i]) == r0), "kept", $sformatf(
                   "%s: clean block %08h missed after the walk", what, good[i] + 8 * k));
      end
    end
    idle(4);
    check_that(ev_log.size() == ev0, "after-walk", $sformatf(
               "%s: err_o event on the lookups after the walk", what));
  endtask

  function automatic void finish();
    $display("checks %0d, walks %0d, AXI reads %0d, err_o events %0d", n_checks, n_walks, n_reads,
             ev_log.size());
    if (n_err == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d error(s), first: %s", n_err, first_err);
      $fatal(1, "tb_ic_check failed");
    end
  endfunction

  initial begin
    #(64'd10 * 64'd400_000);
    fail("watchdog", "global cycle limit reached");
    finish();
  end

  initial begin : main
    exp_ev_t exp[$];
    addr_t good[$];
    addr_t bad[$];
    addr_t la;
    addr_t lw0;
    addr_t lw1;
    addr_t lt;
    bit hit;
    bit error;
    dword_t data;
    int unsigned s;
    rst_n = 1'b0;
    req_valid = 1'b0;
    req = '0;
    invalidate = 1'b0;
    enable = 1'b1;
    epoch = '0;
    check = 1'b0;
    mem_req_ready = 1'b0;
    mem_rsp_valid = 1'b0;
    mem_rsp = '0;
    inj_data = '0;
    inj_tag = '0;
    cyc = 0;
    repeat (4) @(posedge clk);
    #0.5;
    rst_n = 1'b1;
    idle(4);
    info($sformatf(
         "tb_ic_check: I-cache %0d bytes, %0d way(s), %0d sets, TagW %0d, %0d reads per walk",
         Cfg.ic_bytes,
         Ways,
         Sets,
         TagW,
         Depth
         ));
    check_that(!check_busy && req_ready, "reset", "check walk busy or lookups refused after reset");

    // Phase 1: an empty cache, then clean lines in the first, a middle and the last set.
    exp.delete();
    walk("empty cache", exp, 0, 0, 0, 0);
    good.delete();
    bad.delete();
    good.push_back(CodeBase + 32 * 0);
    good.push_back(CodeBase + 32 * (Sets / 2));
    good.push_back(CodeBase + 32 * (Sets - 1));
    if (Ways == 2) good.push_back(CodeBase + 32 * (Sets / 2) + WaySpan);
    foreach (good[i]) fill(good[i]);
    walk("clean lines", exp, 0, 0, 0, 0);
    after_walk("clean lines", good, bad);

    // Phase 2: planted errors, each in a cold set; clean lines of phase 1 stay.
    exp.delete();
    bad.delete();
    s = 3;  // data bit 5 (lower group), doubleword 2
    plant(CodeBase + 32 * s, 2, 0, 0, 1, 5);
    exp.push_back(wev(s, 2, CodeBase + 32 * s, 0, 2'b01, 0));
    bad.push_back(CodeBase + 32 * s);
    s = 4;  // data parity bit 65 (upper group), doubleword 3
    plant(CodeBase + 32 * s, 3, 0, 0, 1, 65);
    exp.push_back(wev(s, 3, CodeBase + 32 * s, 0, 2'b10, 0));
    bad.push_back(CodeBase + 32 * s);
    s = 6;  // tag bit 0: the stored tag names another line; found at doubleword 0
    plant(CodeBase + 32 * s, 1, 1, 0, 0, 0);
    exp.push_back(wev(s, 0, (CodeBase + 32 * s) ^ (32'h1 << (5 + SetW)), 1, 2'b00, 0));
    bad.push_back(CodeBase + 32 * s);
    s = 7;  // tag parity bit and data bit 40 in one line: one event at doubleword 0, and none at
            // doubleword 1 (the way is invalid after the first)
    plant(CodeBase + 32 * s, 0, 1, TagW, 1, 40);
    exp.push_back(wev(s, 0, CodeBase + 32 * s, 1, 2'b10, 0));
    bad.push_back(CodeBase + 32 * s);
    if (Ways == 2) begin
      // Errors in both ways of set 9 at doubleword 1: one event, the address of way 0's line
      s   = 9;
      lw0 = CodeBase + 32 * s;
      lw1 = lw0 + WaySpan;
      plant(lw0, 1, 0, 0, 1, 7);
      plant(lw1, 1, 0, 0, 1, 9);
      exp.push_back(wev(s, 1, lw0, 0, 2'b01, 0));
      bad.push_back(lw0);
      bad.push_back(lw1);
      // A tag parity error in way 1 alone (set 10: a clean line in way 0)
      s   = 10;
      lw0 = CodeBase + 32 * s;
      lw1 = lw0 + WaySpan;
      fill(lw0);
      plant(lw1, 2, 1, TagW, 0, 0);
      exp.push_back(wev(s, 0, lw1, 1, 2'b00, 1));
      good.push_back(lw0);
      bad.push_back(lw1);
    end
    exp.sort() with (item.idx);
    walk("planted errors", exp, 0, 0, 0, 0);
    after_walk("planted errors", good, bad);

    // Phase 3: a refill in flight when the walk starts, its hart's retry lookup waiting during
    // the walk, and a second check_i in the middle (ignored).
    exp.delete();
    bad.delete();
    la = CodeBase + 32 * 12 + 8;
    done_seen[0] = 0;
    lookup(1, la, hit, data, error);
    check_that(!hit, "setup", $sformatf("cold block %08h hits", la));
    walk("refill in flight, waiting lookup, second command", exp, Depth / 2, 0, 1, la);
    check_that(done_seen[0], "refill", "no refill_done for the refill written during the walk");
    check_that(reads(line_of(la)) == 1, "refill", "line refilled during the walk read twice");
    good.push_back(line_of(la));

    // Phase 4: an invalidation during the walk, before the walk reaches a planted error in the
    // last set: no event, and every line misses afterwards.
    exp.delete();
    lt = CodeBase + 32 * (Sets - 2);
    plant(lt, 0, 0, 0, 1, 3);
    walk("invalidation during the walk", exp, 0, 8, 0, 0);
    bad.delete();
    bad.push_back(lt);
    foreach (good[i]) bad.push_back(good[i]);
    good.delete();
    after_walk("invalidation during the walk", good, bad);

    idle(20);
    check_that(beat_q.size() == 0, "mem", "refill beats not delivered");
    finish();
  end

endmodule
