// tb_ic_parity: parity errors of the instruction cache idscp_ic_top, written from the I-cache
// chapter (lookup answer, misses and refills, parity and error events, error injection).
// One compute hart fetches blocks; a miss waits for its refill_done_o pulse and looks the block up
// again. The memory responder accepts every refill request, checks its fields against the
// chapter (src MEM_SRC_IC, tag 0 or 1, the missed block's address, burst, size 3, privileged,
// instr, no write) and answers four beats, critical doubleword first and wrapping, from a memory
// whose every doubleword is a function of its address. The injection controls are cleared at the
// edge after their done pulse, as the injection register does. Each phase arms the injection of
// one refill of a cold line, fetches a block of that line and checks:
// * the instruction data of every fetch (the memory's doubleword);
// * one done pulse per armed control;
// * the refetch: exactly two AXI reads of the line (the refill that wrote the flipped codeword,
//   and the refetch after the lookup that found the error), none later;
// * exactly one err_o event, one cycle after the answer of the lookup that found the error:
//   src ERR_SRC_IC, sev SEV_CORRECTED, hart, addr the block address of that lookup, syndrome[0]
//   the tag parity error, syndrome[2:1] the data parity errors of the halves, syndrome[15:4] 0;
//   syndrome[3] 0 with one way; with two ways the test checks that errors in the two ways of one
//   set carry opposite syndrome[3] bits (the chapter does not say which invalid way a refill
//   takes);
// * afterwards every block of the line hits with its data and no read.
// Phases: tag parity bit (TagW) flipped, tag bit 0 flipped, data bit 40 (parity of [63:32]),
// data bit 3 (parity of [31:0]), tag parity bit and data bit 3 flipped in the same refill write;
// with two ways, a line in each way of one set, each with a tag parity error; then a lookup of
// the line in way 1 while way 0 of its set holds a line with a tag parity error (a clean hit, no
// read, one corrected event for way 0, no second copy of the line).
// Reading of the chapter taken here: a way whose tag has a parity error is a miss on that way, so
// it is not the hit way and its data is not checked ("data of the hit way"): with a tag parity
// error and a data parity error in the same way, syndrome[2:1] is 0.
`include "idscp_tb_cfg.svh"

module tb_ic_parity;

  import idscp_pkg::*;
  import idscp_cmp_pkg::*;

  localparam idscp_cfg_pkg::cfg_t Cfg = `IDSCP_TB_CFG;
  localparam int unsigned N = Cfg.num_cmp_harts;
  localparam int unsigned Ways = Cfg.ic_ways;
  localparam int unsigned Sets = Cfg.ic_bytes / (32 * Ways);
  localparam int unsigned SetW = $clog2(Sets);
  localparam int unsigned TagW = 32 - 5 - SetW;
  localparam int unsigned WaySpan = Sets * 32;  // address distance of two lines of one set
  localparam int unsigned MemLatency = 6;  // cycles from the request handshake to the first beat
  localparam int unsigned FetchLimit = 400;  // cycles a fetch may take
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

  // Memory responder: beats waiting for their cycle (one beat per cycle, in order)
  mem_rsp_t beat_q[$];
  longint beat_t[$];
  int unsigned reads_of[addr_t];  // AXI reads per line address
  int unsigned n_reads;

  // Monitors
  err_event_t ev_log[$];
  longint ev_cyc[$];
  bit done_seen[N];
  int unsigned data_done_cnt;
  int unsigned tag_done_cnt;
  bit clr_data;
  bit clr_tag;

  function automatic void fail(string id, string msg);
    n_err++;
    if (first_err == "") first_err = {id, ": ", msg};
    if (n_err <= 40) $display("[%0d] ERROR %s: %s", cyc, id, msg);
  endfunction

  function automatic void check(bit ok, string id, string msg);
    n_checks++;
    if (!ok) fail(id, msg);
  endfunction

  function automatic void info(string msg);
    $display("[%0d] %s", cyc, msg);
  endfunction

  function automatic addr_t line_of(addr_t a);
    return {a[31:5], 5'b00000};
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
  // Cycle step: the injection controls clear after their done pulse; then, with the outputs of
  // the new cycle settled, the monitors sample and the memory responder drives the cycle.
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
    check(
        (r.src == MEM_SRC_IC) && !r.write && r.burst && (r.size == 3) && r.privileged &&
          r.instr && (r.addr[2:0] == 0) && (r.tag <= 1) && (r.hart == 1) && (r.wstrb == 0),
        "mem-req", $sformatf(
        "refill request src %0d tag %0d hart %0d addr %08h write %0d burst %0d size %0d "
        , r.src,
        r.tag,
        r.hart,
        r.addr,
        r.write,
        r.burst,
        r.size
        ));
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
    // Memory port: the request presented in this cycle is accepted at the next edge
    mem_req_ready = 1'b1;
    if (mem_req_valid) mem_accept(mem_req);
    if ((beat_q.size() != 0) && (beat_t[0] <= cyc)) begin
      mem_rsp_valid = 1'b1;
      mem_rsp = beat_q.pop_front();
      void'(beat_t.pop_front());
    end else begin
      mem_rsp_valid = 1'b0;
      mem_rsp = '0;
    end
  endtask

  // ------------------------------------------------------------------------------------------
  // Fetch: one lookup; on a miss, wait for the hart's refill_done pulse and look up again.
  // ------------------------------------------------------------------------------------------
  longint rsp_cyc[$];  // answer cycles of the lookups that missed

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
    check(rsp_valid, "rsp-valid", $sformatf("no answer in the cycle after the lookup of %08h", a));
    hit   = rsp.hit;
    data  = rsp.data;
    error = rsp.error;
    if (!hit) begin
      check((data == '0) && !error, "rsp-miss", $sformatf(
            "miss of %08h answers data %016h error %0d", a, data, error));
      rsp_cyc.push_back(cyc);
    end
  endtask

  // Fetches block a; returns the number of misses.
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
    check(!error, "rsp-error", $sformatf("%08h answered error = 1", a));
    check(data == mem_dw(a), "rsp-data", $sformatf(
          "%08h answered %016h, memory holds %016h", a, data, mem_dw(a)));
  endtask

  task automatic idle(int unsigned n);
    repeat (n) step();
  endtask

  function automatic int unsigned reads(addr_t l);
    return reads_of.exists(l) ? reads_of[l] : 0;
  endfunction

  // ------------------------------------------------------------------------------------------
  // One phase: arm the controls, fetch block blk of line l (cold), check the refetch, the event
  // and the data; every block of the line hits afterwards. Returns the event's syndrome.
  // ------------------------------------------------------------------------------------------
  task automatic phase(string what, addr_t l, int unsigned blk, bit arm_tag, int unsigned tag_bit,
                       bit arm_data, int unsigned data_bit, logic [2:0] exp_syn,
                       output logic [15:0] syn);
    int unsigned misses;
    int unsigned r0;
    int unsigned ev0;
    int unsigned tdone0;
    int unsigned ddone0;
    addr_t a;
    err_event_t e;
    info($sformatf("phase %s: line %08h block %0d", what, l, blk));
    a = l + 8 * blk;
    r0 = reads(l);
    ev0 = ev_log.size();
    tdone0 = tag_done_cnt;
    ddone0 = data_done_cnt;
    rsp_cyc.delete();
    check(r0 == 0, "setup", $sformatf("%s: line %08h is not cold", what, l));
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
    fetch(1, a, misses);
    idle(4);
    check(misses == 2, "refetch", $sformatf(
          "%s: %0d misses, expected 2 (cold miss, error)", what, misses));
    check(reads(l) == 2, "refetch", $sformatf(
          "%s: %0d AXI reads of line %08h, expected 2 (refill, refetch)", what, reads(l), l));
    check(tag_done_cnt - tdone0 == (arm_tag ? 1 : 0), "inj-done", $sformatf(
          "%s: %0d tag done pulses", what, tag_done_cnt - tdone0));
    check(data_done_cnt - ddone0 == (arm_data ? 1 : 0), "inj-done", $sformatf(
          "%s: %0d data done pulses", what, data_done_cnt - ddone0));
    check(!inj_tag.armed && !inj_data.armed, "inj-done", $sformatf(
          "%s: an injection control is still armed", what));
    syn = '0;
    if (ev_log.size() - ev0 != 1) begin
      fail("err-count", $sformatf("%s: %0d err_o events, expected 1", what, ev_log.size() - ev0));
    end else begin
      e   = ev_log[ev0];
      syn = e.syndrome;
      check((e.src == ERR_SRC_IC) && (e.sev == SEV_CORRECTED) && (e.hart == 1) && (e.addr == a),
            "err-fields", $sformatf(
            "%s: event %s, expected src IC, corrected, hart 1, addr %08h", what, ev_s(e), a));
      check(e.syndrome[2:0] == exp_syn, "err-syndrome", $sformatf(
            "%s: event %s, syndrome[2:0] expected %03b", what, ev_s(e), exp_syn));
      check(e.syndrome[15:4] == '0, "err-syndrome", $sformatf(
            "%s: event %s, syndrome[15:4] not 0", what, ev_s(e)));
      if (Ways == 1)
        check(!e.syndrome[3], "err-syndrome", $sformatf(
              "%s: event %s, syndrome[3] set with one way", what, ev_s(e)));
      check((rsp_cyc.size() == 2) && (ev_cyc[ev0] == rsp_cyc[1] + 1), "err-timing", $sformatf(
            "%s: event in cycle %0d, not one cycle after the answer of the second lookup",
            what,
            ev_cyc[ev0]
            ));
    end
    // Every block of the line now hits with its data, without a read or an event
    ev0 = ev_log.size();
    for (int i = 0; i < 4; i++) begin
      fetch(1, l + 8 * i, misses);
      check(misses == 0, "refetched-hit", $sformatf(
            "%s: block %08h misses after the refetch", what, l + 8 * i));
    end
    idle(4);
    check(reads(l) == 2, "refetched-hit", $sformatf(
          "%s: line %08h read again after the refetch", what, l));
    check(ev_log.size() == ev0, "err-count", $sformatf("%s: err_o event after the refetch", what));
  endtask

  // ------------------------------------------------------------------------------------------
  // A clean hit with a tag parity error in the other way of the set (answer rule 2: a valid way
  // with an equal tag and no parity error of its own hits). lw1 is valid in way 1 and lw0 in
  // way 0 of one set, lw0 not recently used; lk is a cold line of the same set. The refill of lk
  // takes way 0 (the not-recently-used way) with its tag parity bit flipped, and its hart does
  // not look it up again, so way 0 holds a valid line with a tag parity error. A lookup of lw1
  // then hits with its data and no AXI read, and the error in way 0 gives one corrected event
  // (syndrome[0], way bit 0, no data error: way 0 is not the hit way) and clears way 0's valid
  // bit. Afterwards every block of lw1 hits without a read or an event (no second copy of the
  // line), and lk misses once and refills into way 0 (the invalid way) without disturbing lw1.
  // ------------------------------------------------------------------------------------------
  task automatic other_way_error(addr_t lw1, addr_t lw0, addr_t lk);
    bit hit;
    bit error;
    dword_t data;
    int unsigned misses;
    int unsigned r0;
    int unsigned ev0;
    int unsigned tdone0;
    longint t0;
    longint t_rsp;
    addr_t a;
    err_event_t e;
    info($sformatf(
         "phase tag parity error in the other way: line %08h in way 1, %08h in way 0", lw1, lw0));
    check(reads(lk) == 0, "setup", $sformatf("line %08h is not cold", lk));
    // lw1 most recently used, so that the next allocation of the set takes way 0
    fetch(1, lw1, misses);
    check(misses == 0, "setup", $sformatf("line %08h of way 1 does not hit", lw1));
    // Refill of lk into way 0 with the tag parity bit flipped, not looked up again
    ev0 = ev_log.size();
    tdone0 = tag_done_cnt;
    inj_tag = '0;
    inj_tag.armed = 1'b1;
    inj_tag.bit_a = 6'(TagW);
    done_seen[0] = 0;
    lookup(1, lk, hit, data, error);
    check(!hit, "setup", $sformatf("cold line %08h hits", lk));
    t0 = cyc;
    while (!done_seen[0] && (cyc - t0 <= FetchLimit)) step();
    check(done_seen[0], "refill-done", $sformatf("no refill_done after the miss of %08h", lk));
    idle(4);
    check(tag_done_cnt - tdone0 == 1, "inj-done", $sformatf(
          "other way: %0d tag done pulses", tag_done_cnt - tdone0));
    check(!inj_tag.armed, "inj-done", "other way: the tag injection control is still armed");
    check(reads(lk) == 1, "setup", $sformatf("%0d AXI reads of line %08h, expected 1", reads(lk), lk
          ));
    check(ev_log.size() == ev0, "err-count", "other way: err_o event before the lookup");
    // The lookup of lw1: a clean hit, one corrected event for way 0
    r0 = n_reads;
    a  = lw1 + 8;
    lookup(1, a, hit, data, error);
    t_rsp = cyc;
    check(hit && !error && (data == mem_dw(a)), "other-way-hit", $sformatf(
          "other way: %08h answered hit %0d error %0d data %016h, expected a hit with %016h",
          a,
          hit,
          error,
          data,
          mem_dw(
              a
          )
          ));
    idle(4);
    check(n_reads == r0, "other-way-hit", $sformatf(
          "other way: %0d AXI reads after the lookup of %08h, expected none", n_reads - r0, a));
    if (ev_log.size() - ev0 != 1) begin
      fail("err-count", $sformatf("other way: %0d err_o events, expected 1", ev_log.size() - ev0));
    end else begin
      e = ev_log[ev0];
      check((e.src == ERR_SRC_IC) && (e.sev == SEV_CORRECTED) && (e.hart == 1) && (e.addr == a),
            "err-fields", $sformatf(
            "other way: event %s, expected src IC, corrected, hart 1, addr %08h", ev_s(e), a));
      check(e.syndrome == 16'h0001, "err-syndrome", $sformatf(
            "other way: event %s, expected syndrome 0001 (tag parity error, way 0)", ev_s(e)));
      check(ev_cyc[ev0] == t_rsp + 1, "err-timing", $sformatf(
            "other way: event in cycle %0d, answer in cycle %0d", ev_cyc[ev0], t_rsp));
    end
    // No second copy of lw1: every block hits, no read, no event
    ev0 = ev_log.size();
    for (int i = 0; i < 4; i++) begin
      fetch(1, lw1 + 8 * i, misses);
      check(misses == 0, "other-way-hit", $sformatf(
            "other way: block %08h misses after the error in the other way", lw1 + 8 * i));
    end
    idle(4);
    check(n_reads == r0, "other-way-hit", $sformatf(
          "other way: line %08h read after the error in the other way", lw1));
    check(ev_log.size() == ev0, "err-count", "other way: err_o event on the later hits");
    // Way 0 is invalid: lk refills once more, into way 0, and lw1 stays in way 1
    fetch(1, lk, misses);
    check(misses == 1, "other-way-refill", $sformatf(
          "other way: %0d misses of %08h after its way was cleared, expected 1", misses, lk));
    check(reads(lk) == 2, "other-way-refill", $sformatf(
          "other way: %0d AXI reads of line %08h, expected 2", reads(lk), lk));
    fetch(1, lw1 + 16, misses);
    check(misses == 0, "other-way-refill", $sformatf(
          "other way: line %08h evicted by the refill of %08h into way 0", lw1, lk));
    idle(4);
    check(ev_log.size() == ev0, "err-count", "other way: err_o event after the refill of way 0");
  endtask

  function automatic void finish();
    $display("checks %0d, AXI reads %0d, err_o events %0d, done pulses tag %0d data %0d", n_checks,
             n_reads, ev_log.size(), tag_done_cnt, data_done_cnt);
    if (n_err == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d error(s), first: %s", n_err, first_err);
      $fatal(1, "tb_ic_parity failed");
    end
  endfunction

  initial begin
    #(64'd10 * 64'd200_000);
    fail("watchdog", "global cycle limit reached");
    finish();
  end

  initial begin : main
    logic [15:0] syn;
    logic [15:0] syn_x;
    int unsigned misses;
    addr_t lx;
    addr_t ly;
    rst_n = 1'b0;
    req_valid = 1'b0;
    req = '0;
    invalidate = 1'b0;
    enable = 1'b1;
    epoch = '0;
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
         "tb_ic_parity: I-cache %0d bytes, %0d way(s), %0d sets, TagW %0d",
         Cfg.ic_bytes,
         Ways,
         Sets,
         TagW
         ));
    // Cold lines of different sets; tag codeword bit TagW is the parity bit
    phase("tag parity bit", CodeBase + 32 * 2, 1, 1, TagW, 0, 0, 3'b001, syn);
    phase("tag bit 0", CodeBase + 32 * 3, 2, 1, 0, 0, 0, 3'b001, syn);
    phase("data bit 40 (upper half)", CodeBase + 32 * 4, 0, 0, 0, 1, 40, 3'b100, syn);
    phase("data bit 3 (lower half)", CodeBase + 32 * 5, 3, 0, 0, 1, 3, 3'b010, syn);
    phase("tag parity bit and data bit 3", CodeBase + 32 * 6, 0, 1, TagW, 1, 3, 3'b001, syn);
    if (Ways == 2) begin
      // Two lines of one set, each with a tag parity error; the second refill takes the way the
      // first does not hold, so the two events name opposite ways.
      lx = CodeBase + 32 * 7;
      ly = lx + WaySpan;
      phase("way of the first line", lx, 0, 1, TagW, 0, 0, 3'b001, syn_x);
      phase("way of the second line", ly, 1, 1, TagW, 0, 0, 3'b001, syn);
      check(syn[3] != syn_x[3], "err-way", $sformatf(
            "errors in the two ways of one set both have syndrome[3] = %0d", syn[3]));
      fetch(1, lx + 16, misses);
      check(misses == 0, "other-way", "first line of the set no longer hits");
      check(reads(lx) == 2, "other-way", "first line of the set read again");
      // The line of way 1 is looked up while way 0 of its set has a tag parity error
      other_way_error(syn_x[3] ? lx : ly, syn_x[3] ? ly : lx, lx + 2 * WaySpan);
    end
    idle(20);
    check(beat_q.size() == 0, "mem", "refill beats not delivered");
    finish();
  end

endmodule
