// tb_wdt: unit test of the watchdog idscp_wdt_top, written from the watchdog chapter and the
// watchdog and heartbeat tables of the register chapter.
// clk_core (2.5 ns) and clk_aon run in a random phase, first at 4:1 (10 ns), then at a ratio
// that is not an integer (7.3 ns, with a new random phase). The two resets are separate signals,
// asserted together (power-on) and released each synchronously to its own clock, in a random
// order, and each asserted alone (phases below).
// Register accesses are checked against the model dv/unit/wdt/idscp_wdt_model.sv (values,
// errors), and their timing against the chapter's bounds: WDT responses 3 to 4 clk_aon plus 4 to
// 5 clk_core cycles after acceptance (error offsets answered without the crossing),
// rb_req_ready_o low from acceptance to the response, heartbeat responses exactly one cycle later
// and ready always 1, no response without an accepted request. Events are checked against
// windows computed from the kick's acceptance and response times (the kick executes at a clk_aon
// edge in between): stage-1 expiry k + 1 + STAGE1, stage-2 expiry k + 1 + STAGE2, timeout_irq_o
// 3 to 4 clk_core cycles after STATUS, err_o 1 clk_aon plus 4 to 5 clk_core cycles after the
// expiry (stage 2 first, then stage 1 by ascending hart), reset_req_o changing only at clk_aon
// edges and held until the core reset is seen. Monitors that run in every phase: every err_o
// event has the chapter's fields, every stage-1 event comes with its timeout_irq_o level, every
// rise of timeout_irq_o is followed by the event of its hart, every stage-2 event by reset_req_o
// high.
// Phases per clock ratio: reset values; error offsets of both blocks; registers, strobes and
// masters; heartbeats (hb_set_i and SET writes of every master, hart ids outside 1..N, compute
// writes to FLAGS, heartbeats of several harts close together, pulses in every cycle across kicks
// and next to single pulses of other harts, never lost; the kick clears the flags); stage-1
// expiry with flagged and unflagged harts, STATUS W1C and timeout_irq_o falling before the
// clearing response; writes of EXT and DBG to KICK and heartbeat-block writes do not kick; a
// kick swept across the stage-1 expiry edge (the expiry stands, the count restarts, both may
// expire again; the case where the kick met the expiry edge is required); a STATUS clear swept
// across the expiry edge (a bit set at the clearing edge stays set); a limit written below the
// count; disable and enable; lock (every register under lock, KICK and STATUS still writable,
// the locked limits in force); stage-2 expiry and reset_req_o; random register traffic,
// heartbeat-block traffic and heartbeat pulses in parallel with expiries (configuration
// registers exact, FLAGS within the heartbeat bounds, STATUS equal to timeout_irq_o); resets
// under that traffic (nothing from before the reset comes out after it); RESET_CAUSE (stage-2
// expiry, missed harts, the count of watchdog resets saturating at 255, W1C by strobe) with a
// SoC model that answers the reset request with rst_core_ni alone after a random delay and for
// a random time (pulses shorter than a clk_aon cycle included): the request falls 3 to 4 clk_aon
// cycles after rst_core_ni falls, the counter keeps counting (stage 1 expires on the kick's
// schedule), configuration, lock, flags and STATUS are kept, the first access is accepted 4 to
// 5 clk_aon plus 3 to 4 clk_core cycles after the release; a stage-2 expiry during the core
// reset (recorded, no request, no event); the core reset alone under traffic at a random phase
// (the access in flight as a whole or not at all, heartbeats in flight kept or dropped, nothing
// from before comes out after); the always-on reset alone under traffic, with the request high
// (every register at its reset value, the request cleared, the access outstanding answered with
// error, heartbeats sent during the reset set their flags afterwards).
// Readings of the chapter taken here:
// * MONITOR bit 31 and CTRL bits 2..31 are not fields: they read 0.
// * A write to WDT FLAGS (read only) is ignored without error.
// * A write by EXT or DBG to a register other than KICK acts like a control-core write (the
//   block does not check the master); compute writes to the WDT block are not sent (the chapter
//   does not say whether a compute KICK write is a kick or an error).
// * A WDT write answers with rdata 0.
// * An expiry sets STATUS at the end of the expiry cycle; windows allow one clk_aon cycle more
//   on either side.
// * A heartbeat reaches the always-on flags at most 13 clk_aon plus 8 clk_core cycles after its
//   pulse (4 to 5 cycles, plus up to one more round trip, with margin).
// Checks are counted per category and printed; a category without any check or any mismatch
// fails the test.
`include "idscp_tb_cfg.svh"
`include "idscp_wdt_upset_paths.svh"

module tb_wdt;

  import idscp_pkg::*;
  import idscp_regmap_pkg::*;
  import idscp_wdt_tb_pkg::idscp_wdt_model;

  localparam idscp_cfg_pkg::cfg_t Cfg = `IDSCP_TB_CFG;
  localparam int N = Cfg.num_cmp_harts;
  localparam real CoreNs = 2.5;
  localparam real AonNs4 = 10.0;  // 4:1
  localparam real AonNsOdd = 7.3;  // not an integer ratio
  localparam real MaxSimNs = 40_000_000.0;
  localparam int MaxReports = 4;
  localparam logic [7:0] HartMask = 8'(((1 << N) - 1) << 1);
  localparam logic [31:0] Stage2Bit = 32'h8000_0000;
  // Heartbeat to the always-on flags: 4 to 5 clk_aon cycles, plus up to one round trip of the
  // crossing (8 clk_aon plus 8 clk_core cycles) when it is busy, with margin.
  localparam real HbMaxAon = 13.0;
  localparam real HbMaxCore = 8.0;
  localparam realtime Never = 1.0e15;

  logic clk_core;
  logic clk_aon;
  logic rst_core_n;
  logic rst_aon_n;
  logic rb_valid;
  logic rb_ready;
  rb_req_t rb_req;
  logic rb_rsp_valid;
  rb_rsp_t rb_rsp;
  logic hb_valid;
  logic hb_ready;
  rb_req_t hb_req;
  logic hb_rsp_valid;
  rb_rsp_t hb_rsp;
  logic [N-1:0] hb_set;
  logic [N-1:0] timeout_irq;
  logic reset_req;
  err_event_t err;
  err_event_t verr;

  idscp_wdt_top #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_core_i    (clk_core),
      .rst_core_ni   (rst_core_n),
      .clk_aon_i     (clk_aon),
      .rst_aon_ni    (rst_aon_n),
      .test_en_i     (1'b0),
      .rb_req_valid_i(rb_valid),
      .rb_req_ready_o(rb_ready),
      .rb_req_i      (rb_req),
      .rb_rsp_valid_o(rb_rsp_valid),
      .rb_rsp_o      (rb_rsp),
      .hb_req_valid_i(hb_valid),
      .hb_req_ready_o(hb_ready),
      .hb_req_i      (hb_req),
      .hb_rsp_valid_o(hb_rsp_valid),
      .hb_rsp_o      (hb_rsp),
      .hb_set_i      (hb_set),
      .timeout_irq_o (timeout_irq),
      .reset_req_o   (reset_req),
      .err_o         (err),
      .voter_err_o   (verr)
  );

  // ------------------------------- clocks -------------------------------------------------
  real aon_ns;
  real aon_skew;  // one-off delay of the next clk_aon half period: a new random phase
  realtime last_aon_edge;
  initial begin
    clk_core = 1'b0;
    forever #(CoreNs / 2.0) clk_core = ~clk_core;
  end
  initial begin
    aon_ns   = AonNs4;
    aon_skew = 0.0;
    clk_aon  = 1'b0;
    #(real'($urandom_range(9999)) / 1000.0);  // random phase
    forever begin
      #(aon_ns / 2.0 + aon_skew);
      aon_skew = 0.0;
      clk_aon  = ~clk_aon;
    end
  end
  always @(posedge clk_aon) last_aon_edge = $realtime;

  // ------------------------------- reporting ----------------------------------------------
  int unsigned n_errors;
  int unsigned cat_n[string];
  int unsigned chk_n[string];
  string phase;

  function automatic void chk(input bit ok, input string what, input string detail);
    string key;
    if (!chk_n.exists(what)) chk_n[what] = 0;
    chk_n[what]++;
    if (ok) return;
    key = {phase, ": ", what};
    n_errors++;
    if (!cat_n.exists(key)) cat_n[key] = 0;
    cat_n[key]++;
    if (cat_n[key] <= MaxReports) $display("MISMATCH %0t [%s] %s", $realtime, key, detail);
  endfunction

  initial begin
    #(MaxSimNs);
    $display("TEST FAILED: watchdog: simulation time limit");
    $fatal(1, "tb_wdt: watchdog");
  end

  // ------------------------------- protocol assertions ------------------------------------
  // The drivers send one request at a time, apart from the back-to-back heartbeat FLAGS reads
  // of the upset phase (hb_burst).
  bit hb_burst;
  property p_pulse(v, burst);
    @(posedge clk_core) disable iff (!rst_core_n || burst) v |=> !v;
  endproperty
  a_rb_rsp_pulse :
  assert property (p_pulse(rb_rsp_valid, 1'b0));
  a_hb_rsp_pulse :
  assert property (p_pulse(hb_rsp_valid, hb_burst));
  property p_hb_ready;
    @(posedge clk_core) disable iff (!rst_core_n) hb_ready;
  endproperty
  a_hb_ready :
  assert property (p_hb_ready);

  // Responses only for accepted requests (also right after a reset under traffic).
  int rb_open;
  int hb_open;
  always @(posedge clk_core) begin
    if (rst_core_n !== 1'b1) begin
      rb_open = 0;
      hb_open = 0;
    end else begin
      if (rb_rsp_valid === 1'b1) begin
        chk(rb_open > 0, "response only for an accepted request", "WDT response without request");
        if (rb_open > 0) rb_open--;
      end
      if (hb_rsp_valid === 1'b1) begin
        chk(hb_open > 0, "response only for an accepted request",
            "heartbeat response without request");
        if (hb_open > 0) hb_open--;
      end
      if ((rb_valid === 1'b1) && (rb_ready === 1'b1)) rb_open++;
      if ((hb_valid === 1'b1) && (hb_ready === 1'b1)) hb_open++;
    end
  end

  // ------------------------------- monitors -----------------------------------------------
  idscp_wdt_model m;
  typedef struct {
    realtime t;
    err_event_t e;
  } err_rec_t;
  err_rec_t err_q[$];
  realtime irq_rise[8];
  realtime irq_fall[8];
  int unsigned irq_rises[8];
  realtime irq_last1[8];  // last clk_core edge at which timeout_irq_o of hart h was 1 / 0
  realtime irq_last0[8];
  realtime irq_wait_ev[8];  // rise of timeout_irq_o still waiting for its err_o event
  logic [N-1:0] irq_prev;
  realtime rreq_rise;
  bit mon_on;
  int unsigned reset_epoch;  // counts the resets: accesses in flight at a reset end there
  int unsigned cv_flag_bounds;  // FLAGS reads checked against the heartbeat bounds

  // Bound from a STATUS rise to its err_o event (1 clk_aon plus 4 to 5 clk_core cycles, the
  // events ahead of it and one more round trip of a busy crossing), with margin.
  function automatic realtime ev_bound();
    return 5.0 * aon_ns + real'(14 + N) * CoreNs;
  endfunction

  always @(posedge clk_core) begin
    if (rst_core_n && mon_on) begin
      chk(err.valid !== 1'bx, "err_o.valid known", "X");
      for (int h = 1; h <= N; h++) begin
        if ((timeout_irq[h-1] === 1'b1) && (irq_rise[h] < 0.0)) begin
          irq_rise[h] = $realtime;
          irq_rises[h]++;
        end
        if ((timeout_irq[h-1] === 1'b0) && (irq_rise[h] >= 0.0) && (irq_fall[h] < irq_rise[h]))
          irq_fall[h] = $realtime;
        if (timeout_irq[h-1] === 1'b1) irq_last1[h] = $realtime;
        if (timeout_irq[h-1] === 1'b0) irq_last0[h] = $realtime;
        if ((timeout_irq[h-1] === 1'b1) && (irq_prev[h-1] !== 1'b1) && (irq_wait_ev[h] < 0.0))
          irq_wait_ev[h] = $realtime;
      end
      irq_prev = timeout_irq;
      if (err.valid === 1'b1) begin
        err_q.push_back('{$realtime, err});
        chk(
            (err.src == ERR_SRC_WDT) && (err.addr == '0) && (err.syndrome == '0) &&
                (((err.sev == SEV_UNCORRECTED) && (err.hart >= 1) && (int'(err.hart) <= N)) ||
                 ((err.sev == SEV_FATAL) && (err.hart == '0))),
            "err_o event fields", $sformatf(
            "src %0d sev %0d hart %0d addr 0x%08h syndrome 0x%04h",
            err.src,
            err.sev,
            err.hart,
            err.addr,
            err.syndrome
            ));
        if ((err.sev == SEV_UNCORRECTED) && (err.hart >= 1) && (int'(err.hart) <= N)) begin
          chk(irq_last1[err.hart] >= $realtime - ev_bound(),
              "err_o stage-1 event with its timeout_irq_o", $sformatf(
              "hart %0d: timeout_irq_o last high at %0t", err.hart, irq_last1[err.hart]));
          if (irq_wait_ev[err.hart] >= 0.0)
            chk(1'b1, "timeout_irq_o rise followed by its err_o event", "");
          irq_wait_ev[err.hart] = -1.0;
        end
        if (err.sev == SEV_FATAL)
          chk(reset_req === 1'b1, "err_o stage-2 event with reset_req_o", "reset_req_o low");
      end
      for (int h = 1; h <= N; h++) begin
        if ((irq_wait_ev[h] >= 0.0) && ($realtime - irq_wait_ev[h] > ev_bound())) begin
          chk(1'b0, "timeout_irq_o rise followed by its err_o event", $sformatf(
              "hart %0d: rise at %0t, no event", h, irq_wait_ev[h]));
          irq_wait_ev[h] = -1.0;
        end
      end
    end
  end

  // Closes the rise-to-event check of every hart (counted as checked).
  function automatic void settle_irq_events();
    for (int h = 1; h <= N; h++) begin
      if (irq_wait_ev[h] < 0.0) chk(1'b1, "timeout_irq_o rise followed by its err_o event", "");
    end
  endfunction

  // The reset request changes only at clk_aon edges; it falls (rst_aon_ni high) only 3 to 4
  // clk_aon cycles after rst_core_ni fell, and that fall is a watchdog reset (RESET_CAUSE
  // counts it).
  realtime core_fall_t;
  int unsigned n_rreq_falls;
  always @(negedge rst_core_n) core_fall_t = $realtime;
  // The initial values of time 0 are not changes of the request.
  always @(reset_req) begin
    if ((rst_aon_n === 1'b1) && ($realtime > 0.0)) begin
      chk($realtime == last_aon_edge, "reset_req_o at clk_aon edges", $sformatf(
          "changed at %0t, last clk_aon edge %0t", $realtime, last_aon_edge));
      if (reset_req === 1'b1) rreq_rise = $realtime;
      if (reset_req === 1'b0) begin
        chk(
            (core_fall_t >= 0.0) && ($realtime - core_fall_t >= 3.0 * aon_ns - CoreNs) &&
                ($realtime - core_fall_t <= 4.0 * aon_ns + CoreNs),
            "reset_req_o held until the core reset is seen", $sformatf(
            "fell at %0t, rst_core_ni fell at %0t", $realtime, core_fall_t));
        m.count_reset();
        n_rreq_falls++;
      end
    end
  end

  function automatic void clear_irq_log();
    for (int h = 0; h < 8; h++) begin
      irq_rise[h]  = -1.0;
      irq_fall[h]  = -1.0;
      irq_rises[h] = 0;
    end
    err_q.delete();
    rreq_rise = -1.0;
  endfunction

  function automatic void clear_monitors();
    clear_irq_log();
    for (int h = 0; h < 8; h++) begin
      irq_last1[h]   = -1.0;
      irq_last0[h]   = -1.0;
      irq_wait_ev[h] = -1.0;
    end
    irq_prev = '0;
  endfunction

  // ------------------------------- heartbeat and kick history -----------------------------
  // Send times of the heartbeats of every hart (hb_set_i pulses, compute SET writes) and the
  // acceptance and response times of the kicks: the bounds of FLAGS when the exact time of a
  // flag set is not known (random traffic).
  typedef struct {
    realtime ka;
    realtime kr;
  } kick_rec_t;
  kick_rec_t kq[$];
  realtime hb_sent[8][$];

  always @(posedge clk_core) begin
    if (rst_core_n === 1'b1) begin
      for (int h = 1; h <= N; h++) if (hb_set[h-1] === 1'b1) hb_sent[h].push_back($realtime);
    end
  end

  function automatic realtime hb_bound();
    return HbMaxAon * aon_ns + HbMaxCore * CoreNs;
  endfunction

  function automatic void hist_reset(input realtime t);
    kq.delete();
    kq.push_back('{t, t});
    for (int h = 0; h < 8; h++) hb_sent[h].delete();
  endfunction

  function automatic void hist_kick_accepted(input realtime t);
    realtime keep;
    kq.push_back('{t, Never});
    while (kq.size() > 4) void'(kq.pop_front());
    keep = kq[0].ka - hb_bound() - 10.0 * aon_ns;
    for (int h = 1; h <= N; h++) begin
      while ((hb_sent[h].size() > 0) && (hb_sent[h][0] < keep)) void'(hb_sent[h].pop_front());
    end
  endfunction

  function automatic bit hb_in(input int h, input realtime a, input realtime b);
    foreach (hb_sent[h][i]) if ((hb_sent[h][i] >= a) && (hb_sent[h][i] <= b)) return 1'b1;
    return 1'b0;
  endfunction

  // Flags that may be set / must be set when the always-on flags are sampled between t_lo and
  // t_hi. May: a heartbeat sent after the acceptance of the last kick surely executed before
  // t_lo, less the crossing bound. Must: a heartbeat sent after the response of the last kick
  // accepted before t_hi that had time to cross before t_lo.
  function automatic void flag_bounds(input realtime t_lo, input realtime t_hi,
                                      output logic [7:0] may1, output logic [7:0] must1);
    int j;
    int k;
    j = 0;
    k = 0;
    foreach (kq[i]) begin
      if (kq[i].kr <= t_lo) j = i;
      if (kq[i].ka <= t_hi) k = i;
    end
    may1  = '0;
    must1 = '0;
    for (int h = 1; h <= N; h++) begin
      may1[h]  = hb_in(h, kq[j].ka - hb_bound(), t_hi);
      must1[h] = (kq[k].kr < Never) && hb_in(h, kq[k].kr, t_lo - hb_bound());
    end
  endfunction

  function automatic void check_flag_bounds(input logic [31:0] v, input realtime t_lo,
                                            input realtime t_hi, input string what);
    logic [7:0] may1;
    logic [7:0] must1;
    flag_bounds(t_lo, t_hi, may1, must1);
    chk((v[31:8] == '0) && ((v[7:0] & ~may1) == '0) && ((v[7:0] & must1) == must1), {
        what, " within the heartbeat bounds"}, $sformatf(
        "0x%08h, may be set 0x%02h, must be set 0x%02h", v, may1, must1));
    cv_flag_bounds++;
  endfunction


  // ------------------------------- drivers ------------------------------------------------
  logic [N-1:0] hb_cont;  // harts pulsing hb_set_i in every cycle
  logic [N-1:0] hb_once;  // one pulse in the next cycle
  always @(negedge clk_core) begin
    hb_set  = hb_cont | hb_once;
    hb_once = '0;
  end

  function automatic rb_req_t mk(input rb_master_e mst, input int hart, input logic [31:0] base,
                                 input logic [11:0] off, input bit write, input logic [31:0] data,
                                 input logic [3:0] strb);
    rb_req_t r;
    r.master = mst;
    r.hart   = hart_id_t'(hart);
    r.addr   = base | {20'h0, off};
    r.write  = write;
    r.strb   = strb;
    r.wdata  = data;
    return r;
  endfunction

  realtime last_ta;  // acceptance time of the last WDT access
  realtime last_tr;  // response time of the last WDT access
  realtime lat_acc_min;
  realtime lat_acc_max;
  realtime lat_hb_min;
  realtime lat_hb_max;
  // FLAGS and STATUS reads are checked against bounds instead of the model (random traffic and
  // the STATUS clear at the expiry edge).
  bit loose_fs;

  function automatic bit is_off(input rb_req_t r, input logic [11:0] off);
    return {r.addr[11:2], 2'b00} == off;
  endfunction

  // STATUS read between ta and tr: every hart bit equals timeout_irq_o of the hart at a clk_core
  // edge from ta to 5 cycles after tr (the synchronizer delay); bit 31 implies reset_req_o.
  task automatic check_status_read(input logic [31:0] v, input realtime ta, input realtime tr);
    int unsigned ep;
    ep = reset_epoch;
    repeat (5) @(posedge clk_core);
    if (ep != reset_epoch) return;
    for (int h = 1; h <= N; h++) begin
      chk((v[h] ? irq_last1[h] : irq_last0[h]) >= ta, "STATUS read equal to timeout_irq_o",
          $sformatf(
          "hart %0d: STATUS %b, timeout_irq_o last 1 at %0t, last 0 at %0t, read %0t",
          h,
          v[h],
          irq_last1[h],
          irq_last0[h],
          ta
          ));
    end
    chk(!v[31] || (reset_req === 1'b1), "STATUS read equal to timeout_irq_o",
        "bit 31 set, reset_req_o low");
    chk((v & ~(Stage2Bit | 32'(HartMask))) == '0, "STATUS read equal to timeout_irq_o", $sformatf(
        "bits outside the harts and bit 31: 0x%08h", v));
  endtask

  // One WDT access: waits for ready, checks the response and its timing, applies the model.
  // Executed by one server process (one copy of the checking code in the build); wdt_io hands
  // the request to it.
  rb_req_t srv_rb_req;
  rb_rsp_t srv_rb_rsp;
  bit srv_rb_go;
  bit srv_rb_done;
  initial begin
    srv_rb_go   = 1'b0;
    srv_rb_done = 1'b0;
    forever begin
      wait (srv_rb_go);
      wdt_io_body(srv_rb_req, srv_rb_rsp);
      srv_rb_go   = 1'b0;
      srv_rb_done = 1'b1;
    end
  end

  task automatic wdt_io(input rb_req_t r, output rb_rsp_t rsp);
    wait (!srv_rb_go);
    srv_rb_req  = r;
    srv_rb_done = 1'b0;
    srv_rb_go   = 1'b1;
    wait (srv_rb_done);
    rsp = srv_rb_rsp;
  endtask

  bit io_open;  // a WDT access accepted and not answered
  bit raw_rd;  // reads whose value the caller checks against several outcomes
  rb_req_t io_req;
  int unsigned aon_epoch;  // counts the always-on resets alone
  realtime aon_fall_t;
  task automatic wdt_io_body(input rb_req_t r, output rb_rsp_t rsp);
    int unsigned aon_ep;
    bit exp_err;
    logic [31:0] exp_rdata;
    int n;
    realtime lo;
    realtime hi;
    bit kick_acc;
    int unsigned ep;
    ep  = reset_epoch;
    rsp = '0;
    @(negedge clk_core);
    if (ep != reset_epoch) return;  // a reset under traffic ends the access
    rb_valid = 1'b1;
    rb_req = r;
    n = 0;
    while (rb_ready !== 1'b1) begin
      @(negedge clk_core);
      n++;
      if ((n > 400) || (ep != reset_epoch)) break;
    end
    if (ep != reset_epoch) return;
    chk(n <= 400, "rb_req_ready_o", "never ready");
    @(posedge clk_core);
    if (ep != reset_epoch) return;
    last_ta  = $realtime;
    io_open  = 1'b1;
    io_req   = r;
    aon_ep   = aon_epoch;
    kick_acc = m.is_kick(r);
    if (kick_acc) hist_kick_accepted(last_ta);
    @(negedge clk_core);
    if (ep != reset_epoch) return;
    rb_valid = 1'b0;
    rb_req = rb_req_t'({$urandom, $urandom, $urandom});
    n = 0;
    while ((rb_rsp_valid !== 1'b1) && (n < 400)) begin
      chk(rb_ready === 1'b0, "rb_req_ready_o low until the response", "ready high");
      @(negedge clk_core);
      n++;
      if (ep != reset_epoch) return;
    end
    last_tr = $realtime;
    io_open = 1'b0;
    if (kick_acc) kq[kq.size()-1].kr = last_tr;
    rsp = rb_rsp;
    if ((aon_ep != aon_epoch) ||
        ((aon_fall_t >= 0.0) && (last_tr > aon_fall_t) &&
         (last_ta < aon_fall_t + 5.0 * CoreNs))) begin
      // The always-on domain was reset while the access was outstanding (accepted before the
      // crossing's core side entered reset, 3 to 4 clk_core cycles after rst_aon_ni fell):
      // answered at once with error and rdata 0 once the crossing is in reset; the reset erased
      // its effect either way.
      if (last_tr > aon_fall_t + 5.0 * CoreNs) begin
        chk((rsp.error === 1'b1) && (rsp.rdata === '0), "access outstanding at the always-on reset",
            $sformatf("error %b rdata 0x%08h", rsp.error, rsp.rdata));
      end
      return;
    end
    m.wdt_access(r, exp_err, exp_rdata);
    chk(rb_rsp_valid === 1'b1, "WDT response", "no response");
    if (raw_rd) return;  // the caller checks the value (state not known exactly)
    chk(rsp.error === exp_err, "WDT response error", $sformatf(
        "%s 0x%03h master %0d: error %b, expected %b",
        r.write ? "write" : "read",
        r.addr[11:0],
        r.master,
        rsp.error,
        exp_err
        ));
    if (loose_fs && !r.write && !exp_err && is_off(r, WDT_FLAGS)) begin
      check_flag_bounds(rsp.rdata, last_ta, last_tr, "WDT FLAGS");
    end else if (loose_fs && !r.write && !exp_err && is_off(r, WDT_STATUS)) begin
      check_status_read(rsp.rdata, last_ta, last_tr);
    end else begin
      chk(rsp.rdata === exp_rdata, "WDT response data", $sformatf(
          "%s 0x%03h master %0d: 0x%08h, expected 0x%08h",
          r.write ? "write" : "read",
          r.addr[11:0],
          r.master,
          rsp.rdata,
          exp_rdata
          ));
    end
    if (exp_err) begin
      hi = 2.0 * aon_ns + 2.0 * CoreNs;
      chk((last_tr - last_ta) < hi, "WDT error latency (no crossing)", $sformatf(
          "%0t", last_tr - last_ta));
    end else begin
      // Back to back, the read-data cell may still complete the previous handshake: up to 1
      // clk_aon plus 2 clk_core cycles more.
      lo = 3.0 * aon_ns + 3.0 * CoreNs;
      hi = 5.0 * aon_ns + 8.0 * CoreNs;
      chk(((last_tr - last_ta) >= lo) && ((last_tr - last_ta) <= hi), "WDT access latency",
          $sformatf("%0t, bounds %0t..%0t", last_tr - last_ta, lo, hi));
      if ((last_tr - last_ta) < lat_acc_min) lat_acc_min = last_tr - last_ta;
      if ((last_tr - last_ta) > lat_acc_max) lat_acc_max = last_tr - last_ta;
    end
  endtask

  task automatic wait_until(input realtime t);
    while ($realtime <= t) @(posedge clk_core);
  endtask

  task automatic ww(input logic [11:0] off, input logic [31:0] data);
    rb_rsp_t rsp;
    wdt_io(mk(RB_MST_CC, 0, WdtBase, off, 1'b1, data, 4'hF), rsp);
  endtask

  task automatic wr(input logic [11:0] off);
    rb_rsp_t rsp;
    wdt_io(mk(RB_MST_CC, 0, WdtBase, off, 1'b0, $urandom, 4'hF), rsp);
  endtask

  // Read whose value the caller checks.
  task automatic wr_v(input logic [11:0] off, output logic [31:0] v);
    rb_rsp_t rsp;
    bit l;
    l = loose_fs;
    loose_fs = 1'b1;
    wdt_io(mk(RB_MST_CC, 0, WdtBase, off, 1'b0, $urandom, 4'hF), rsp);
    loose_fs = l;
    v = rsp.rdata;
  endtask

  task automatic kick();
    ww(WDT_KICK, $urandom);
  endtask

  logic [7:0] hb_pending;  // heartbeats sent, not yet seen in FLAGS
  bit hb_poll;  // FLAGS polled while heartbeats cross: the value is checked by wait_flags

  // One heartbeat-block access: ready 1, response exactly one cycle later. Executed by one
  // server process, like wdt_io.
  rb_req_t srv_hb_req;
  bit srv_hb_go;
  bit srv_hb_done;
  initial begin
    srv_hb_go   = 1'b0;
    srv_hb_done = 1'b0;
    forever begin
      wait (srv_hb_go);
      hb_io_body(srv_hb_req);
      srv_hb_go   = 1'b0;
      srv_hb_done = 1'b1;
    end
  end

  task automatic hb_io(input rb_req_t r);
    wait (!srv_hb_go);
    srv_hb_req  = r;
    srv_hb_done = 1'b0;
    srv_hb_go   = 1'b1;
    wait (srv_hb_done);
  endtask

  task automatic hb_io_body(input rb_req_t r);
    logic [31:0] exp_rdata;
    int flag_h;
    bit exp_err;
    realtime t_acc;
    int unsigned ep;
    ep = reset_epoch;
    @(negedge clk_core);
    if (ep != reset_epoch) return;  // a reset under traffic ends the access
    hb_valid = 1'b1;
    hb_req   = r;
    chk(hb_ready === 1'b1, "hb_req_ready_o", "not 1");
    exp_err = m.hb_access(r, exp_rdata, flag_h);
    @(posedge clk_core);
    if (ep != reset_epoch) return;
    t_acc = $realtime;
    if (flag_h != 0) hb_sent[flag_h].push_back(t_acc);
    @(negedge clk_core);
    if (ep != reset_epoch) return;
    hb_valid = 1'b0;
    hb_req   = rb_req_t'({$urandom, $urandom, $urandom});
    chk(hb_rsp_valid === 1'b1, "heartbeat response one cycle later", "no response");
    chk(hb_rsp.error === exp_err, "heartbeat response error", $sformatf(
        "%s 0x%03h master %0d hart %0d: %b, expected %b",
        r.write ? "write" : "read",
        r.addr[11:0],
        r.master,
        r.hart,
        hb_rsp.error,
        exp_err
        ));
    if (loose_fs && !r.write && !exp_err && is_off(r, HEARTBEAT_FLAGS)) begin
      check_flag_bounds(hb_rsp.rdata, t_acc - 5.0 * CoreNs, t_acc + CoreNs, "heartbeat FLAGS");
    end else if (!hb_poll) begin
      chk(hb_rsp.rdata === exp_rdata, "heartbeat response data", $sformatf(
          "%s 0x%03h: 0x%08h, expected 0x%08h",
          r.write ? "write" : "read",
          r.addr[11:0],
          hb_rsp.rdata,
          exp_rdata
          ));
    end
    if (flag_h != 0) hb_pending |= 8'(1 << flag_h);
  endtask

  // Waits until the heartbeat FLAGS register shows want (bits of HartMask), at most the
  // chapter's bound; then the model takes the flags.
  task automatic wait_flags(input logic [7:0] want, input realtime t0);
    realtime bound;
    bit seen;
    bound = hb_bound() + 4.0 * CoreNs;
    seen  = 1'b0;
    while (!seen && (($realtime - t0) < bound + 4.0 * aon_ns)) begin
      hb_poll = 1'b1;
      hb_io(mk(RB_MST_CC, 0, HeartbeatBase, HEARTBEAT_FLAGS, 1'b0, 0, 4'hF));
      hb_poll = 1'b0;
      seen = ((hb_rsp.rdata[7:0] & want) == want);
      if (seen) begin
        if (($realtime - t0) < lat_hb_min) lat_hb_min = $realtime - t0;
        if (($realtime - t0) > lat_hb_max) lat_hb_max = $realtime - t0;
      end
    end
    chk(seen && (($realtime - t0) <= bound), "heartbeat to FLAGS latency", $sformatf(
        "flags 0x%02h after %0t, want 0x%02h", hb_rsp.rdata[7:0], $realtime - t0, want));
    m.set_flags(want);
    hb_pending &= ~want;
  endtask

  // ------------------------------- reset --------------------------------------------------
  // Both resets asserted together (at any time: under traffic too), released each synchronously
  // to its clock in a random order.
  task automatic do_reset();
    reset_epoch++;
    rst_core_n = 1'b0;
    rst_aon_n = 1'b0;
    mon_on = 1'b0;
    rb_valid = 1'b0;
    hb_valid = 1'b0;
    hb_cont = '0;
    hb_once = '0;
    hb_pending = '0;
    loose_fs = 1'b0;
    hb_poll = 1'b0;
    repeat ($urandom_range(4, 2)) @(posedge clk_aon);
    if ($urandom_range(1) == 0) begin
      @(negedge clk_aon);
      rst_aon_n = 1'b1;
      repeat ($urandom_range(3)) @(negedge clk_core);
      @(negedge clk_core);
      rst_core_n = 1'b1;
    end else begin
      @(negedge clk_core);
      rst_core_n = 1'b1;
      repeat ($urandom_range(3)) @(negedge clk_core);
      @(negedge clk_aon);
      rst_aon_n = 1'b1;
    end
    m.reset();
    hist_reset($realtime);
    clear_monitors();
    mon_on = 1'b1;
    repeat (4) @(posedge clk_aon);
    chk(reset_req === 1'b0, "reset values", "reset_req_o high after reset");
    chk(timeout_irq === '0, "reset values", "timeout_irq_o high after reset");
    chk(err_q.size() == 0, "reset values", "err_o event after reset");
    clear_irq_log();
  endtask

  // ------------------------------- directed phases ----------------------------------------
  task automatic read_all();
    rb_rsp_t rsp;
    rb_master_e mst[3] = '{RB_MST_CC, RB_MST_EXT, RB_MST_DBG};
    foreach (mst[i]) begin
      wdt_io(mk(mst[i], 0, WdtBase, WDT_CTRL, 1'b0, 0, 4'hF), rsp);
      wdt_io(mk(mst[i], 0, WdtBase, WDT_KICK, 1'b0, 0, 4'hF), rsp);
      wdt_io(mk(mst[i], 0, WdtBase, WDT_STAGE1, 1'b0, 0, 4'hF), rsp);
      wdt_io(mk(mst[i], 0, WdtBase, WDT_STAGE2, 1'b0, 0, 4'hF), rsp);
      wdt_io(mk(mst[i], 0, WdtBase, WDT_MONITOR, 1'b0, 0, 4'hF), rsp);
      wdt_io(mk(mst[i], 0, WdtBase, WDT_FLAGS, 1'b0, 0, 4'hF), rsp);
      wdt_io(mk(mst[i], 0, WdtBase, WDT_STATUS, 1'b0, 0, 4'hF), rsp);
      wdt_io(mk(mst[i], 0, WdtBase, WDT_RESET_CAUSE, 1'b0, 0, 4'hF), rsp);
      hb_io(mk(mst[i], 0, HeartbeatBase, HEARTBEAT_SET, 1'b0, 0, 4'hF));
      hb_io(mk(mst[i], 0, HeartbeatBase, HEARTBEAT_FLAGS, 1'b0, 0, 4'hF));
    end
    hb_io(mk(RB_MST_CMP, 1, HeartbeatBase, HEARTBEAT_SET, 1'b0, 0, 4'hF));
    hb_io(mk(RB_MST_CMP, N, HeartbeatBase, HEARTBEAT_FLAGS, 1'b0, 0, 4'hF));
  endtask

  task automatic dir_holes();
    rb_rsp_t rsp;
    phase = "error offsets";
    for (int o = 7; o < 1024; o += 1 + $urandom_range(6)) begin
      wdt_io(mk(RB_MST_CC, 0, WdtBase, 12'(4 * o), 1'($urandom), '1, 4'hF), rsp);
    end
    for (int o = 2; o < 1024; o++) begin
      hb_io(mk(
            rb_master_e'($urandom_range(
                3
            )),
            $urandom_range(
                7
            ),
            HeartbeatBase,
            12'(4 * o),
            1'($urandom),
            '1,
            4'hF
            ));
    end
    wdt_io(mk(RB_MST_EXT, 0, WdtBase, WDT_KICK, 1'b1, '1, 4'hF), rsp);
    wdt_io(mk(RB_MST_DBG, 0, WdtBase, WDT_KICK, 1'b1, '1, 4'hF), rsp);
    wdt_io(mk(RB_MST_EXT, 0, WdtBase, WDT_KICK, 1'b0, '1, 4'hF), rsp);
    read_all();
  endtask

  task automatic dir_registers();
    rb_rsp_t rsp;
    phase = "registers, strobes and masters";
    ww(WDT_STAGE1, 32'h1234_5678);
    wdt_io(mk(RB_MST_CC, 0, WdtBase, WDT_STAGE1, 1'b1, 32'hAABB_CCDD, 4'b0101), rsp);
    wr(WDT_STAGE1);
    wdt_io(mk(RB_MST_CC, 0, WdtBase, WDT_STAGE2, 1'b1, 32'h0102_0304, 4'b1010), rsp);
    wr(WDT_STAGE2);
    wdt_io(mk(RB_MST_EXT, 0, WdtBase, WDT_STAGE2, 1'b1, 32'h0000_0999, 4'hF), rsp);
    wr(WDT_STAGE2);
    ww(WDT_MONITOR, 32'hFFFF_FFFF);
    wr(WDT_MONITOR);
    wdt_io(mk(RB_MST_CC, 0, WdtBase, WDT_MONITOR, 1'b1, 32'h0, 4'hE), rsp);  // no strobe 0
    wr(WDT_MONITOR);
    ww(WDT_MONITOR, 32'h0000_0001);  // bit 0: not a hart
    wr(WDT_MONITOR);
    wdt_io(mk(RB_MST_CC, 0, WdtBase, WDT_CTRL, 1'b1, 32'hFFFF_FFFD, 4'hE), rsp);  // no strobe 0
    wr(WDT_CTRL);
    ww(WDT_FLAGS, 32'hFFFF_FFFF);  // read only
    wr(WDT_FLAGS);
    ww(WDT_STATUS, 32'hFFFF_FFFF);
    wr(WDT_STATUS);
    // Sub-word address of a register.
    wdt_io(mk(RB_MST_CC, 0, WdtBase, WDT_STAGE1 + 12'd2, 1'b1, 32'h00FF_0000, 4'b0100), rsp);
    wr(WDT_STAGE1 + 12'd1);
    for (int i = 0; i < 8; i++) begin
      wdt_io(mk(
             RB_MST_CC, 0, WdtBase, (i % 2) ? WDT_STAGE1 : WDT_STAGE2, 1'b1, $urandom, 4'($urandom)
             ), rsp);
      wr((i % 2) ? WDT_STAGE1 : WDT_STAGE2);
    end
    ww(WDT_STAGE1, 32'h0000_FFFF);
    ww(WDT_STAGE2, 32'h000F_FFFF);
    ww(WDT_MONITOR, 32'h0);
    read_all();
  endtask

  task automatic pulse(input int h);
    @(negedge clk_core);
    hb_once[h-1] = 1'b1;
  endtask

  task automatic dir_heartbeats();
    realtime t0;
    rb_master_e mst[3] = '{RB_MST_CC, RB_MST_EXT, RB_MST_DBG};
    phase = "heartbeats";
    kick();
    // hb_set_i of each hart, alone.
    for (int h = 1; h <= N; h++) begin
      pulse(h);
      t0 = $realtime + CoreNs;
      wait_flags(8'(1 << h), t0);
      wr(WDT_FLAGS);
      hb_io(mk(RB_MST_CC, 0, HeartbeatBase, HEARTBEAT_FLAGS, 1'b0, 0, 4'hF));
      kick();
      wr(WDT_FLAGS);
      repeat (4) @(posedge clk_core);
      hb_io(mk(RB_MST_CC, 0, HeartbeatBase, HEARTBEAT_FLAGS, 1'b0, 0, 4'hF));
    end
    // SET writes: every master, every hart id; only compute harts 1..N set their flag; compute
    // writes to FLAGS are ignored.
    foreach (mst[i]) begin
      for (int h = 0; h < 8; h++) begin
        hb_io(mk(mst[i], h, HeartbeatBase, HEARTBEAT_SET, 1'b1, '1, 4'hF));
        hb_io(mk(mst[i], h, HeartbeatBase, HEARTBEAT_FLAGS, 1'b1, '1, 4'hF));
      end
    end
    hb_io(mk(RB_MST_CMP, 0, HeartbeatBase, HEARTBEAT_SET, 1'b1, '1, 4'hF));
    for (int h = 1; h < 8; h++) begin
      hb_io(mk(RB_MST_CMP, h, HeartbeatBase, HEARTBEAT_FLAGS, 1'b1, '1, 4'hF));
      hb_io(mk(RB_MST_CMP, h, HeartbeatBase, HEARTBEAT_SET, 1'b0, '1, 4'hF));
    end
    for (int h = N + 1; h < 8; h++) begin
      hb_io(mk(RB_MST_CMP, h, HeartbeatBase, HEARTBEAT_SET, 1'b1, '1, 4'hF));
    end
    repeat (12) @(posedge clk_aon);
    hb_io(mk(RB_MST_CC, 0, HeartbeatBase, HEARTBEAT_FLAGS, 1'b0, 0, 4'hF));
    wr(WDT_FLAGS);
    for (int h = 1; h <= N; h++) begin
      t0 = $realtime + CoreNs;
      hb_io(mk(RB_MST_CMP, h, HeartbeatBase, HEARTBEAT_SET, 1'b1, 32'h0, 4'($urandom)));
      wait_flags(8'(1 << h), t0);
    end
    wr(WDT_FLAGS);
    kick();
    wr(WDT_FLAGS);
    // Heartbeats of two harts close together (the second while the first crosses), and a pulse
    // in the same cycle as a SET write of another hart: none is lost.
    for (int g = 0; g < 12; g++) begin
      int a;
      int b;
      a = 1 + $urandom_range(N - 1);
      b = 1 + ((a + $urandom_range(N - 1)) % N);
      pulse(a);
      repeat (g) @(negedge clk_core);
      t0 = $realtime + CoreNs;  // bound from the later heartbeat
      if (g % 3 == 2) begin
        hb_once[b-1] = 1'b1;
        hb_io(mk(RB_MST_CMP, a, HeartbeatBase, HEARTBEAT_SET, 1'b1, 32'h0, 4'hF));
      end else begin
        hb_once[b-1] = 1'b1;
      end
      wait_flags(8'((1 << a) | (1 << b)), t0);
      wr(WDT_FLAGS);
      kick();
      wr(WDT_FLAGS);
    end
    // Pulses in every cycle across kicks: after each kick the flag is back within the bound.
    hb_cont = '1;
    for (int i = 0; i < 6; i++) begin
      kick();
      t0 = $realtime;
      wait_flags(HartMask, t0);
      wr(WDT_FLAGS);
    end
    hb_cont = '0;
    repeat (12) @(posedge clk_aon);
    kick();
    wr(WDT_FLAGS);
    // One hart pulsing in every cycle, single pulses of the others: none is lost.
    if (N > 1) begin
      for (int i = 0; i < 6; i++) begin
        hb_cont = N'(1 << (i % N));
        repeat ($urandom_range(8)) @(negedge clk_core);
        for (int h = 1; h <= N; h++) begin
          hb_once[h-1] = 1'b1;
          repeat ($urandom_range(2)) @(negedge clk_core);
        end
        t0 = $realtime;  // bound from the last single pulse
        wait_flags(HartMask, t0);
        hb_cont = '0;
        repeat (12) @(posedge clk_aon);
        wr(WDT_FLAGS);
        kick();
        wr(WDT_FLAGS);
      end
    end
    // A pulse right after the kick's response is never lost.
    for (int h = 1; h <= N; h++) begin
      hb_once[h-1] = 1'b1;
      @(negedge clk_core);
      kick();
      // The pulse was sent before this kick: it may have been cleared by it; send one more.
      hb_once[h-1] = 1'b1;
      t0 = $realtime + CoreNs;
      wait_flags(8'(1 << h), t0);
      // The first pulse may still be crossing (it may set the flag after the kick): settle.
      repeat (12) @(posedge clk_aon);
    end
    wr(WDT_FLAGS);
    kick();
  endtask

  // Expected-time window of an expiry of limit lim after the last kick (acceptance ka, response
  // kr): the STATUS bit is visible from k + 1 + lim + 1 clk_aon edges, k between ka and kr.
  function automatic void exp_window(input realtime ka, input realtime kr, input int lim,
                                     output realtime lo, output realtime hi);
    lo = ka + real'(lim) * aon_ns;
    hi = kr + real'(lim + 3) * aon_ns;
  endfunction

  task automatic check_stage1(input realtime ka, input realtime kr, input int s1,
                              input logic [7:0] harts);
    realtime lo;
    realtime hi;
    err_rec_t ev[$];
    int idx;
    exp_window(ka, kr, s1, lo, hi);
    for (int h = 1; h <= N; h++) begin
      if (harts[h]) begin
        chk((irq_rise[h] >= lo + 3.0 * CoreNs) && (irq_rise[h] <= hi + 5.0 * CoreNs),
            "stage-1 expiry to timeout_irq_o", $sformatf(
            "hart %0d: rise %0t, window %0t..%0t", h, irq_rise[h], lo, hi));
      end else begin
        chk(irq_rise[h] < 0.0, "timeout_irq_o of flagged or unmonitored harts", $sformatf(
            "hart %0d rose at %0t", h, irq_rise[h]));
      end
    end
    // err_o: one stage-1 event per hart, ascending.
    foreach (err_q[i]) if (err_q[i].e.sev != SEV_FATAL) ev.push_back(err_q[i]);
    idx = 0;
    for (int h = 1; h <= N; h++) begin
      if (harts[h]) begin
        chk(idx < ev.size(), "err_o stage-1 events", $sformatf("no event of hart %0d", h));
        if (idx < ev.size()) begin
          chk(
              (ev[idx].e.src == ERR_SRC_WDT) && (ev[idx].e.sev == SEV_UNCORRECTED) &&
              (ev[idx].e.hart == hart_id_t'(h)) && (ev[idx].e.addr == '0) &&
              (ev[idx].e.syndrome == '0),
              "err_o stage-1 events", $sformatf(
              "src %0d sev %0d hart %0d addr 0x%08h syndrome 0x%04h, expected hart %0d",
              ev[idx].e.src,
              ev[idx].e.sev,
              ev[idx].e.hart,
              ev[idx].e.addr,
              ev[idx].e.syndrome,
              h
              ));
          chk(
              (ev[idx].t >= lo + aon_ns + 3.0 * CoreNs) &&
              (ev[idx].t <= hi + aon_ns + (6.0 + real'(N)) * CoreNs),
              "expiry to err_o latency", $sformatf(
              "hart %0d at %0t, window %0t..%0t", h, ev[idx].t, lo, hi));
          idx++;
        end
      end
    end
    chk(idx == ev.size(), "err_o stage-1 events", $sformatf(
        "%0d events, expected %0d", ev.size(), idx));
  endtask

  task automatic dir_stage1();
    realtime ka;
    realtime kr;
    logic [7:0] flagged;
    rb_rsp_t rsp;
    int s1;
    phase = "stage-1 expiry and STATUS";
    for (int trial = 0; trial < 5; trial++) begin
      s1 = 60 + 20 * trial;
      ww(WDT_STAGE1, 32'(s1));
      ww(WDT_STAGE2, 32'h000F_FFFF);
      ww(WDT_MONITOR, (trial == 3) ? 32'h0 : $urandom | 32'h2);
      ww(WDT_CTRL, 32'h1);
      ww(WDT_STATUS, '1);
      repeat (4) @(posedge clk_core);
      clear_irq_log();
      kick();
      ka = last_ta;
      kr = last_tr;
      flagged = 8'($urandom) & HartMask;
      if (trial == 2) flagged = m.monitor;  // every monitored hart flagged: nothing happens
      for (int h = 1; h <= N; h++) if (flagged[h]) hb_once[h-1] = 1'b1;
      wait_flags(flagged, $realtime);
      if (trial == 4) begin
        // Only a control-core write to the WDT block kicks: EXT and DBG KICK writes (errors)
        // and writes of every master to the heartbeat block neither restart the count nor
        // clear the flags.
        phase = "only the WDT block kicks";
        wait_until(kr + real'(s1 / 2) * aon_ns);
        wdt_io(mk(RB_MST_EXT, 0, WdtBase, WDT_KICK, 1'b1, '1, 4'hF), rsp);
        wdt_io(mk(RB_MST_DBG, 0, WdtBase, WDT_KICK, 1'b1, '1, 4'h1), rsp);
        hb_io(mk(RB_MST_CC, 0, HeartbeatBase, HEARTBEAT_SET, 1'b1, '1, 4'hF));
        hb_io(mk(RB_MST_CC, 0, HeartbeatBase, HEARTBEAT_FLAGS, 1'b1, '1, 4'hF));
        hb_io(mk(RB_MST_CC, 0, HeartbeatBase, 12'h008, 1'b1, '1, 4'hF));
        hb_io(mk(RB_MST_CMP, 1, HeartbeatBase, HEARTBEAT_FLAGS, 1'b1, '1, 4'hF));
        wr(WDT_FLAGS);
      end
      wait_until(kr + real'(s1 + 8) * aon_ns + aon_ns + 20.0 * CoreNs);
      check_stage1(ka, kr, s1, m.stage1_harts());
      m.expire_stage1();
      wr(WDT_STATUS);
      wr(WDT_FLAGS);
      phase = "stage-1 expiry and STATUS";
      // W1C: a write without byte 0 keeps the bits; then a clear: timeout_irq_o falls before
      // the response of the clearing write.
      wdt_io(mk(RB_MST_CC, 0, WdtBase, WDT_STATUS, 1'b1, '1, 4'hE), rsp);
      wr(WDT_STATUS);
      wdt_io(mk(RB_MST_CC, 0, WdtBase, WDT_STATUS, 1'b1, '0, 4'hF), rsp);
      wr(WDT_STATUS);
      ww(WDT_STATUS, {24'h0, HartMask & 8'h0A});
      for (int h = 1; h <= N; h++) begin
        chk(timeout_irq[h-1] === m.status[h], "timeout_irq_o after the clearing response",
            $sformatf("hart %0d: %b, STATUS 0x%08h", h, timeout_irq[h-1], m.status));
      end
      wr(WDT_STATUS);
      ww(WDT_STATUS, '1);
      chk(timeout_irq === '0, "timeout_irq_o after the clearing response", $sformatf(
          "%b", timeout_irq));
      wr(WDT_STATUS);
      kick();
    end
    ww(WDT_CTRL, 32'h0);
  endtask

  int unsigned cv_kick_edge[3];  // kick before, on, after the expiry edge

  // A kick swept across the stage-1 expiry edge, in steps of one clk_core cycle. Outcomes: the
  // kick executed before the expiry edge (one expiry, from the second kick), on it (the expiry
  // stands and the next one follows STAGE1 + 1 cycles later), after it (both expiries, more
  // than STAGE1 + 1 cycles apart). The edge case has to occur.
  task automatic dir_kick_at_expiry();
    realtime ka;
    realtime kr;
    realtime lo;
    realtime hi;
    realtime ka2;
    realtime kr2;
    realtime t1;
    realtime t2;
    realtime gap;
    int s1;
    int n_exp;
    int n_h1;
    phase = "kick at the expiry edge";
    s1 = 40;
    ww(WDT_STAGE1, 32'(s1));
    ww(WDT_STAGE2, 32'h000F_FFFF);
    ww(WDT_MONITOR, {24'h0, HartMask});
    ww(WDT_CTRL, 32'h1);
    for (int d = 0; d < 24; d++) begin
      ww(WDT_STATUS, '1);
      @(posedge clk_aon);
      kick();
      ka = last_ta;
      kr = last_tr;
      clear_irq_log();
      // Second kick accepted so that it executes near the expiry edge.
      wait_until(ka + real'(s1 - 1) * aon_ns + real'(d) * CoreNs);
      kick();
      ka2 = last_ta;
      kr2 = last_tr;
      wait_until(kr2 + real'(s1 + 8) * aon_ns + 20.0 * CoreNs);
      n_exp = 0;
      n_h1 = 0;
      t1 = -1.0;
      t2 = -1.0;
      foreach (err_q[i]) begin
        if (err_q[i].e.sev == SEV_UNCORRECTED) n_exp++;
        if ((err_q[i].e.sev == SEV_UNCORRECTED) && (err_q[i].e.hart == 1)) begin
          n_h1++;
          if (n_h1 == 1) t1 = err_q[i].t;
          if (n_h1 == 2) t2 = err_q[i].t;
        end
      end
      chk(((n_exp == N) && (n_h1 == 1)) || ((n_exp == 2 * N) && (n_h1 == 2)),
          "kick and expiry on one edge: events", $sformatf(
          "%0d stage-1 events (%0d of hart 1), expected %0d or %0d", n_exp, n_h1, N, 2 * N));
      // The last expiry always follows the second kick.
      exp_window(ka2, kr2, s1, lo, hi);
      for (int i = n_exp - N; i < n_exp; i++) begin
        if (i < 0) continue;
        chk(
            (err_q[i].t >= lo + aon_ns + 3.0 * CoreNs) &&
            (err_q[i].t <= hi + aon_ns + (6.0 + real'(N)) * CoreNs),
            "expiry after the kick", $sformatf("event at %0t, window %0t..%0t", err_q[i].t, lo, hi
            ));
      end
      if (n_h1 == 2) begin
        // Two expiries: the first one in the window of the first kick; the distance is STAGE1 + 1
        // cycles (kick on the expiry edge) or more (kick later), never less.
        exp_window(ka, kr, s1, lo, hi);
        chk((t1 >= lo + aon_ns + 3.0 * CoreNs) && (t1 <= hi + aon_ns + (6.0 + real'(N)) * CoreNs),
            "expiry after the kick", $sformatf("first event at %0t, window %0t..%0t", t1, lo, hi));
        gap = t2 - t1;
        chk(gap >= real'(s1 + 1) * aon_ns - 1.5 * CoreNs, "kick and expiry on one edge: count",
            $sformatf("expiries %0t apart, STAGE1 + 1 cycles are %0t", gap, real'(s1 + 1) * aon_ns
            ));
        if (gap < (real'(s1) + 1.5) * aon_ns) cv_kick_edge[1]++;
        else cv_kick_edge[2]++;
      end else begin
        cv_kick_edge[0]++;
      end
      m.expire_stage1();
      wr(WDT_STATUS);
    end
    ww(WDT_STATUS, '1);
    ww(WDT_CTRL, 32'h0);
  endtask

  int unsigned cv_clear_edge[2];  // STATUS clear before or on the expiry edge, after it

  // A STATUS clear swept across the stage-1 expiry edge. A clear executed before the expiry
  // edge or on it leaves the bit set; a clear after it removes a bit that timeout_irq_o showed
  // for at least one clk_aon cycle. A bit that is 0 afterwards without such a pulse was cleared
  // at its own setting edge.
  task automatic dir_status_at_expiry();
    realtime ka;
    logic [31:0] v;
    int s1;
    phase = "STATUS clear at the expiry edge";
    s1 = 40;
    ww(WDT_STAGE1, 32'(s1));
    ww(WDT_STAGE2, 32'h000F_FFFF);
    ww(WDT_MONITOR, {24'h0, HartMask});
    ww(WDT_CTRL, 32'h1);
    for (int d = 0; d < 24; d++) begin
      ww(WDT_STATUS, '1);
      @(posedge clk_aon);
      kick();
      ka = last_ta;
      clear_irq_log();
      wait_until(ka + real'(s1 - 1) * aon_ns + real'(d) * CoreNs);
      ww(WDT_STATUS, {24'h0, HartMask});
      repeat (6) @(posedge clk_core);
      wr_v(WDT_STATUS, v);
      wait_until(ka + real'(s1 + 8) * aon_ns);
      chk(err_q.size() == N, "STATUS clear at the expiry edge: events", $sformatf(
          "%0d events, expected %0d", err_q.size(), N));
      for (int h = 1; h <= N; h++) begin
        if (v[h]) begin
          chk(timeout_irq[h-1] === 1'b1, "STATUS clear at the expiry edge: bit kept", $sformatf(
              "hart %0d: STATUS set, timeout_irq_o %b", h, timeout_irq[h-1]));
          if (h == 1) cv_clear_edge[0]++;
        end else begin
          chk(
              (irq_rise[h] >= 0.0) && (irq_fall[h] > irq_rise[h]) &&
                  (irq_fall[h] - irq_rise[h] >= aon_ns - 1.5 * CoreNs),
              "STATUS clear at the expiry edge: bit kept", $sformatf(
              "hart %0d: STATUS 0 after the expiry, timeout_irq_o rise %0t fall %0t",
              h,
              irq_rise[h],
              irq_fall[h]
              ));
          if (h == 1) cv_clear_edge[1]++;
        end
      end
      m.status = v;
    end
    ww(WDT_STATUS, '1);
    wr(WDT_STATUS);
    ww(WDT_CTRL, 32'h0);
  endtask

  task automatic dir_limits_enable();
    realtime t0;
    phase = "limit below the count, disable and enable";
    ww(WDT_STAGE1, 32'd200);
    ww(WDT_MONITOR, {24'h0, HartMask});
    ww(WDT_CTRL, 32'h1);
    kick();
    repeat (120) @(posedge clk_aon);
    clear_irq_log();
    ww(WDT_STAGE1, 32'd40);  // below the count: no expiry until the next kick
    repeat (200) @(posedge clk_aon);
    chk(err_q.size() == 0, "limit below the count skips the expiry", $sformatf(
        "%0d events", err_q.size()));
    // Disable holds the count at 0; enable starts from 0.
    ww(WDT_CTRL, 32'h0);
    repeat (100) @(posedge clk_aon);
    chk(err_q.size() == 0, "disabled: nothing expires", $sformatf("%0d events", err_q.size()));
    ww(WDT_CTRL, 32'h1);
    t0 = last_ta;
    wait_until(last_tr + 50.0 * aon_ns);
    check_stage1(t0, last_tr, 40, m.stage1_harts());
    m.expire_stage1();
    // Disabled with a STAGE1 below the count: enabling again starts from 0 and expires.
    repeat (20) @(posedge clk_aon);
    ww(WDT_CTRL, 32'h0);
    ww(WDT_STATUS, '1);
    clear_irq_log();
    ww(WDT_CTRL, 32'h1);
    t0 = last_ta;
    wait_until(last_tr + 50.0 * aon_ns);
    check_stage1(t0, last_tr, 40, m.stage1_harts());
    m.expire_stage1();
    ww(WDT_CTRL, 32'h0);
    ww(WDT_STATUS, '1);
    wr(WDT_STATUS);
  endtask

  task automatic dir_lock_stage2();
    realtime ka;
    realtime kr;
    realtime lo;
    realtime hi;
    rb_rsp_t rsp;
    int s2;
    int nf;
    phase = "lock";
    s2 = 90;
    ww(WDT_STAGE1, 32'd50);
    ww(WDT_STAGE2, 32'(s2));
    ww(WDT_MONITOR, {24'h0, HartMask});
    ww(WDT_STATUS, '1);
    // Enable and lock in one write; from here kicks every few accesses keep the count below
    // STAGE1 (the locked limits cannot be raised): STATUS stays 0.
    wdt_io(mk(RB_MST_CC, 0, WdtBase, WDT_CTRL, 1'b1, 32'h3, 4'h1), rsp);
    kick();
    wr(WDT_CTRL);
    ww(WDT_CTRL, 32'h0);  // ignored: locked
    kick();
    ww(WDT_CTRL, 32'h1);
    ww(WDT_CTRL, 32'h2);
    kick();
    wdt_io(mk(RB_MST_CC, 0, WdtBase, WDT_CTRL, 1'b1, 32'h0, 4'h1), rsp);
    wdt_io(mk(RB_MST_EXT, 0, WdtBase, WDT_CTRL, 1'b1, 32'h0, 4'hF), rsp);
    kick();
    ww(WDT_STAGE1, 32'd5);
    wdt_io(mk(RB_MST_CC, 0, WdtBase, WDT_STAGE1, 1'b1, 32'h0, 4'h1), rsp);
    kick();
    ww(WDT_STAGE2, 32'd7);
    wdt_io(mk(RB_MST_CC, 0, WdtBase, WDT_STAGE2, 1'b1, 32'hFFFF_FFFF, 4'h2), rsp);
    kick();
    ww(WDT_MONITOR, 32'h0);
    wdt_io(mk(RB_MST_CC, 0, WdtBase, WDT_MONITOR, 1'b1, 32'h0, 4'h1), rsp);
    kick();
    wr(WDT_CTRL);
    wr(WDT_STAGE1);
    kick();
    wr(WDT_STAGE2);
    wr(WDT_MONITOR);
    kick();
    wr(WDT_STATUS);
    wr(WDT_FLAGS);
    kick();
    wdt_io(mk(RB_MST_EXT, 0, WdtBase, WDT_STAGE1, 1'b0, 0, 4'hF), rsp);
    wdt_io(mk(RB_MST_DBG, 0, WdtBase, WDT_MONITOR, 1'b0, 0, 4'hF), rsp);
    kick();
    wdt_io(mk(RB_MST_DBG, 0, WdtBase, WDT_CTRL, 1'b0, 0, 4'hF), rsp);
    wr(WDT_STATUS);
    phase = "stage-2 expiry";
    ww(WDT_STATUS, '1);
    clear_irq_log();
    kick();
    ka = last_ta;
    kr = last_tr;
    wait_until(kr + real'(s2 + 6) * aon_ns + 20.0 * CoreNs);
    exp_window(ka, kr, s2, lo, hi);
    chk((rreq_rise >= lo) && (rreq_rise <= hi), "stage-2 expiry to reset_req_o", $sformatf(
        "rise %0t, window %0t..%0t", rreq_rise, lo, hi));
    chk(reset_req === 1'b1, "reset_req_o held", "low");
    // The locked limits are in force: stage 1 after 50 cycles, stage 2 after 90.
    check_stage1(ka, kr, 50, m.stage1_harts());
    nf = 0;
    foreach (err_q[i]) begin
      if (err_q[i].e.sev == SEV_FATAL) begin
        nf++;
        chk(
            (err_q[i].e.src == ERR_SRC_WDT) && (err_q[i].e.hart == '0) &&
            (err_q[i].e.addr == '0) && (err_q[i].e.syndrome == '0),
            "err_o stage-2 event", $sformatf("src %0d hart %0d", err_q[i].e.src, err_q[i].e.hart));
        chk((err_q[i].t >= lo + aon_ns) && (err_q[i].t <= hi + aon_ns + 7.0 * CoreNs),
            "expiry to err_o latency", $sformatf("stage 2 at %0t", err_q[i].t));
      end
    end
    chk(nf == 1, "err_o stage-2 event", $sformatf("%0d fatal events", nf));
    m.expire_stage1();
    m.expire_stage2();
    wr(WDT_STATUS);
    // KICK and STATUS stay writable under lock; reset_req_o stays high without a core reset.
    phase = "lock";
    wdt_io(mk(RB_MST_CC, 0, WdtBase, WDT_STATUS, 1'b1, Stage2Bit, 4'h8), rsp);
    wr(WDT_STATUS);
    ww(WDT_STATUS, '1);
    wr(WDT_STATUS);
    chk(timeout_irq === '0, "timeout_irq_o after the clearing response", $sformatf("%b", timeout_irq
        ));
    clear_irq_log();
    kick();
    ka = last_ta;
    kr = last_tr;
    wait_until(kr + 60.0 * aon_ns);
    chk(reset_req === 1'b1, "reset_req_o held", "low without a core reset");
    check_stage1(ka, kr, 50, m.stage1_harts());
    m.expire_stage1();
    wr(WDT_STATUS);
    wr(WDT_CTRL);
    phase = "reset ends the lock";
    do_reset();
    read_all();
    ww(WDT_STAGE1, 32'h0000_1234);
    ww(WDT_CTRL, 32'h1);
    wr(WDT_CTRL);
    wr(WDT_STAGE1);
    ww(WDT_CTRL, 32'h0);
    ww(WDT_STAGE1, 32'h0000_FFFF);
  endtask

  // ------------------------------- random traffic -----------------------------------------
  bit rnd_stop;
  bit rnd_quiet;  // limits far above the traffic's duration: nothing expires

  // Random WDT accesses of the control core, EXT and DBG: configuration registers checked
  // exactly, FLAGS and STATUS against their bounds.
  task automatic rnd_wdt(input int n_ops);
    rb_rsp_t rsp;
    rb_master_e mst;
    logic [11:0] off;
    logic [11:0] offs[7] = '{
        WDT_CTRL,
        WDT_KICK,
        WDT_STAGE1,
        WDT_STAGE2,
        WDT_MONITOR,
        WDT_FLAGS,
        WDT_STATUS
    };
    int r;
    for (int i = 0; (i < n_ops) && !rnd_stop; i++) begin
      r   = $urandom_range(99);
      mst = rb_master_e'(($urandom_range(3) == 0) ? (2 + $urandom_range(1)) : 0);
      if (r < 25) begin
        off = offs[$urandom_range(6)];
        wdt_io(mk(mst, 0, WdtBase, off, 1'b0, $urandom, 4'hF), rsp);
      end else if (r < 37) begin
        kick();
      end else if (r < 45) begin
        ww(WDT_STAGE1, rnd_quiet ? 32'($urandom_range(9000, 5000)) : 32'($urandom_range(150, 20)));
      end else if (r < 50) begin
        ww(WDT_STAGE2, rnd_quiet ? 32'($urandom_range(19000, 10000)) : 32'($urandom_range(600, 150
           )));
      end else if (r < 58) begin
        wdt_io(mk(RB_MST_CC, 0, WdtBase, WDT_MONITOR, 1'b1, $urandom, 4'($urandom)), rsp);
      end else if (r < 70) begin
        wdt_io(mk(RB_MST_CC, 0, WdtBase, WDT_STATUS, 1'b1, $urandom, 4'($urandom)), rsp);
      end else if (r < 75) begin
        wdt_io(mk(
               RB_MST_CC,
               0,
               WdtBase,
               WDT_CTRL,
               1'b1,
               {
                 31'h0, ($urandom_range(7) != 0)
               },
               4'($urandom) | 4'h1
               ), rsp);
      end else if (r < 80) begin
        wdt_io(mk(mst, 0, WdtBase, 12'(4 * $urandom_range(1023, 7)), 1'($urandom), $urandom, 4'hF),
               rsp);
      end else if (r < 85) begin
        wdt_io(
            mk(
            rb_master_e'(2 + $urandom_range(1)), 0, WdtBase, WDT_KICK, 1'b1, $urandom, 4'($urandom)
            ), rsp);
      end else if (r < 88) begin
        if (rnd_quiet) wdt_io(mk(mst, 0, WdtBase, WDT_RESET_CAUSE, 1'b0, 0, 4'hF), rsp);
        else
          wdt_io(mk(RB_MST_CC, 0, WdtBase, WDT_STAGE1, 1'b1, $urandom_range(120, 20), 4'h1), rsp);
      end else if (r < 90) begin
        wdt_io(mk(RB_MST_CC, 0, WdtBase, WDT_RESET_CAUSE, 1'b1, $urandom, 4'($urandom)), rsp);
      end else begin
        wdt_io(mk(RB_MST_CC, 0, WdtBase, WDT_KICK, 1'b1, $urandom, 4'($urandom)), rsp);
      end
      repeat ($urandom_range(20)) @(negedge clk_core);
    end
  endtask

  // Random heartbeat-block accesses: SET writes of every master and hart id, FLAGS reads
  // (bounds), other offsets.
  task automatic rnd_hb();
    int r;
    while (!rnd_stop) begin
      r = $urandom_range(99);
      if (r < 40) begin
        hb_io(mk(
              RB_MST_CMP,
              1 + $urandom_range(
                  N - 1
              ),
              HeartbeatBase,
              HEARTBEAT_SET,
              1'b1,
              $urandom,
              4'($urandom)
              ));
      end else if (r < 55) begin
        hb_io(mk(
              rb_master_e'($urandom_range(
                  3
              )),
              $urandom_range(
                  7
              ),
              HeartbeatBase,
              HEARTBEAT_SET,
              1'($urandom),
              $urandom,
              4'($urandom)
              ));
      end else if (r < 85) begin
        hb_io(mk(
              rb_master_e'($urandom_range(
                  3
              )),
              $urandom_range(
                  7
              ),
              HeartbeatBase,
              HEARTBEAT_FLAGS,
              1'($urandom),
              $urandom,
              4'hF
              ));
      end else begin
        hb_io(mk(
              rb_master_e'($urandom_range(
                  3
              )),
              $urandom_range(
                  7
              ),
              HeartbeatBase,
              12'(4 * $urandom_range(
                  1023, 2
              )),
              1'($urandom),
              $urandom,
              4'hF
              ));
      end
      repeat ($urandom_range(30)) @(negedge clk_core);
    end
  endtask

  // Random hb_set_i pulses: single pulses and bursts in every cycle.
  task automatic rnd_pulses();
    while (!rnd_stop) begin
      @(negedge clk_core);
      for (int h = 1; h <= N; h++) begin
        if ($urandom_range(60) == 0) hb_once[h-1] = 1'b1;
      end
      if ($urandom_range(400) == 0) hb_cont = N'($urandom);
      if ($urandom_range(100) == 0) hb_cont = '0;
    end
    hb_cont = '0;
  endtask

  task automatic rnd_setup();
    ww(WDT_STAGE1, 32'($urandom_range(120, 30)));
    ww(WDT_STAGE2, 32'($urandom_range(3000, 300)));
    ww(WDT_MONITOR, $urandom);
    ww(WDT_STATUS, '1);
    ww(WDT_CTRL, 32'h1);
    kick();
  endtask

  // Random traffic, then the watchdog is stopped and the traffic settles.
  task automatic rnd_phase(input int n_ops);
    phase = "random traffic";
    loose_fs = 1'b1;
    rnd_stop = 1'b0;
    rnd_setup();
    fork
      begin
        rnd_wdt(n_ops);
        rnd_stop = 1'b1;
      end
      rnd_hb();
      rnd_pulses();
    join
    ww(WDT_CTRL, 32'h0);
    repeat (30) @(posedge clk_aon);
    wr(WDT_STATUS);
    wr(WDT_FLAGS);
    settle_irq_events();
    loose_fs = 1'b0;
    // Back to known state: the model takes the settled values.
    begin
      logic [31:0] v;
      wr_v(WDT_STATUS, v);
      m.status = v;
      wr_v(WDT_FLAGS, v);
      m.flags = v[7:0];
      // RESET_CAUSE: stage-2 expiries of the traffic, if any (reset_req_o then high).
      wr_v(WDT_RESET_CAUSE, v);
      chk(v[31] == m.status[31], "RESET_CAUSE at the stage-2 expiry", $sformatf(
          "RESET_CAUSE 0x%08h, STATUS 0x%08h", v, m.status));
      m.reset_cause = v;
    end
  endtask

  // Resets under traffic: the resets are asserted at a random time, with accesses, heartbeats
  // and expiries in flight; nothing from before the reset comes out after it (responses are
  // checked by the protocol monitor), every register has its reset value and the block works.
  task automatic dir_reset_under_traffic();
    for (int trial = 0; trial < 4; trial++) begin
      phase = "reset under traffic";
      loose_fs = 1'b1;
      rnd_stop = 1'b0;
      rnd_setup();
      fork
        rnd_wdt(100000);
        rnd_hb();
        rnd_pulses();
        begin
          repeat ($urandom_range(400, 40)) @(posedge clk_aon);
          #(real'($urandom_range(9999)) / 1000.0);
        end
      join_any
      disable fork;
      rnd_stop = 1'b1;
      do_reset();
      repeat (30) @(posedge clk_aon);
      chk(err_q.size() == 0, "reset under traffic: nothing after the reset", $sformatf(
          "%0d err_o events", err_q.size()));
      chk((timeout_irq === '0) && (reset_req === 1'b0) && (rb_ready === 1'b1),
          "reset under traffic: nothing after the reset", $sformatf(
          "timeout_irq_o %b reset_req_o %b rb_req_ready_o %b", timeout_irq, reset_req, rb_ready));
      read_all();
      ww(WDT_STAGE1, 32'd30);
      ww(WDT_MONITOR, {24'h0, HartMask});
      ww(WDT_CTRL, 32'h1);
      kick();
      begin
        realtime ka;
        realtime kr;
        ka = last_ta;
        kr = last_tr;
        clear_irq_log();
        wait_until(kr + 40.0 * aon_ns);
        check_stage1(ka, kr, 30, m.stage1_harts());
        m.expire_stage1();
      end
      ww(WDT_CTRL, 32'h0);
      ww(WDT_STATUS, '1);
      ww(WDT_STAGE1, 32'h0000_FFFF);
      ww(WDT_MONITOR, 32'h0);
    end
  endtask


  // ------------------------------- reset of one domain alone ------------------------------
  // Core-domain reset alone: rst_core_ni asserted at a random time (random phase to both
  // clocks) for dur_ps, released synchronously to clk_core. Accesses in flight end there; the
  // always-on state (model) is kept. Returns the release time.
  realtime core_rel_t;
  int unsigned n_core_edges;
  always @(posedge clk_core) n_core_edges++;

  task automatic core_reset(input realtime dur);
    int unsigned n_edges0;
    reset_epoch++;
    mon_on = 1'b0;
    #(real'($urandom_range(2499)) / 1000.0);
    n_edges0   = n_core_edges;
    rst_core_n = 1'b0;
    rb_valid   = 1'b0;
    hb_valid   = 1'b0;
    #(dur);
    // Released at a falling edge, or, for a pulse that has not seen a rising edge yet, just
    // after the next rising edge (a reset released synchronously to clk_core). A pulse between
    // two rising edges is not released synchronously, and the triplicated registers' assertion
    // that the voted value is the state loaded at the previous edge does not hold for it.
    if (n_core_edges == n_edges0) begin
      @(posedge clk_core);
      #(0.1);
    end else begin
      @(negedge clk_core);
    end
    rst_core_n = 1'b1;
    core_rel_t = $realtime;
    io_open = 1'b0;
    hb_pending = '0;
    clear_monitors();
    mon_on = 1'b1;
  endtask

  // After a reset of one domain: rb_req_ready_o rises within lo..hi after t0 (the crossing's
  // reset ends), with one clk_core cycle of margin.
  task automatic check_ready_after(input realtime t0, input realtime lo, input realtime hi,
                                   input string what);
    while ((rb_ready !== 1'b1) && ($realtime - t0 < hi + 8.0 * aon_ns)) @(posedge clk_core);
    chk(($realtime - t0 >= lo - CoreNs) && ($realtime - t0 <= hi + CoreNs), what, $sformatf(
        "ready %0t after the release, chapter %0t..%0t", $realtime - t0, lo, hi));
  endtask

  // The chapter counts clk_aon cycles as edges: after a release at any phase the fourth clk_aon
  // edge comes 3 to 4 periods later, the fifth 4 to 5.
  task automatic ready_after_core_reset();
    check_ready_after(core_rel_t, 3.0 * aon_ns + 3.0 * CoreNs, 5.0 * aon_ns + 4.0 * CoreNs,
                      "first access after the core reset");
  endtask

  // First clk_core edge with rb_req_ready_o high after t0, recorded by a process of its own (an
  // access of the traffic may take the ready at once and hold it low until its response).
  realtime first_ready_t;
  task automatic watch_first_ready();
    first_ready_t = -1.0;
    while (rb_ready !== 1'b1) @(posedge clk_core);
    first_ready_t = $realtime;
  endtask

  // Every always-on register read by the control core, compared with the model.
  task automatic read_aon_regs();
    wr(WDT_CTRL);
    wr(WDT_STAGE1);
    wr(WDT_STAGE2);
    wr(WDT_MONITOR);
    wr(WDT_FLAGS);
    wr(WDT_STATUS);
    wr(WDT_RESET_CAUSE);
  endtask

  // Waits for reset_req_o (at most lim + 8 clk_aon cycles after the kick's response).
  task automatic wait_reset_req(input realtime kr, input int lim);
    while ((reset_req !== 1'b1) && ($realtime < kr + real'(lim + 8) * aon_ns)) @(posedge clk_aon);
    chk(reset_req === 1'b1, "stage-2 expiry to reset_req_o", "no reset request");
  endtask

  // SoC model of the reset handshake: on the request it asserts rst_core_ni alone after 0 to 20
  // clk_core cycles, for a random time (a pulse shorter than a clk_aon cycle included); the
  // watchdog must drop the request (checked by the monitor) and count the reset.
  task automatic soc_reset_answer();
    int unsigned n0;
    realtime dur;
    n0 = n_rreq_falls;
    repeat ($urandom_range(20)) @(posedge clk_core);
    case ($urandom_range(
        3
    ))
      0: dur = real'($urandom_range(300, 100)) / 100.0;  // 1 to 3 ns
      1: dur = real'($urandom_range(8, 1)) * CoreNs;
      default: dur = real'($urandom_range(40, 4)) * CoreNs;
    endcase
    core_reset(dur);
    while ((reset_req === 1'b1) && ($realtime < core_rel_t + 6.0 * aon_ns)) @(posedge clk_aon);
    chk((reset_req === 1'b0) && (n_rreq_falls == n0 + 1),
        "reset_req_o held until the core reset is seen", $sformatf(
        "reset_req_o %b after the core reset, %0d falls", reset_req, n_rreq_falls - n0));
    ready_after_core_reset();
  endtask

  // RESET_CAUSE, the reset-request handshake and the always-on state kept through rst_core_ni.
  task automatic dir_reset_cause();
    realtime ka;
    realtime kr;
    logic [7:0] flagged;
    rb_rsp_t rsp;
    int s1;
    int s2;
    phase = "RESET_CAUSE and the core reset alone";
    s1 = 200;
    s2 = 40;
    wr(WDT_RESET_CAUSE);
    ww(WDT_STAGE1, 32'(s1));
    ww(WDT_STAGE2, 32'(s2));
    ww(WDT_MONITOR, {24'h0, HartMask});
    ww(WDT_STATUS, '1);
    ww(WDT_CTRL, 32'h1);
    clear_irq_log();
    kick();
    ka = last_ta;
    kr = last_tr;
    flagged = 8'($urandom) & HartMask & 8'hFC;  // hart 1 misses its heartbeat
    for (int h = 1; h <= N; h++) if (flagged[h]) hb_once[h-1] = 1'b1;
    wait_flags(flagged, $realtime);
    wait_reset_req(kr, s2);
    m.expire_stage2();
    wr(WDT_RESET_CAUSE);  // STAGE2, MISSED = monitored harts without their flag, COUNT 0
    chk(m.reset_cause[1] && m.reset_cause[31], "RESET_CAUSE at the stage-2 expiry", $sformatf(
        "model 0x%08h", m.reset_cause));
    soc_reset_answer();
    // The counter kept counting: stage 1 expires STAGE1 cycles after the kick, not after the
    // core reset; every always-on register is unchanged, COUNT is 1.
    read_aon_regs();
    chk(m.reset_count() == 1, "RESET_CAUSE at the stage-2 expiry", "count not 1");
    wait_until(kr + real'(s1 + 8) * aon_ns + 20.0 * CoreNs);
    check_stage1(ka, kr, s1, m.stage1_harts());
    m.expire_stage1();
    wr(WDT_STATUS);
    chk(reset_req === 1'b0, "no second request without a kick", "reset_req_o high");
    // W1C of each field with its strobe only.
    wdt_io(mk(RB_MST_CC, 0, WdtBase, WDT_RESET_CAUSE, 1'b1, '1, 4'h7), rsp);  // no strobe 3
    wr(WDT_RESET_CAUSE);
    wdt_io(mk(RB_MST_CC, 0, WdtBase, WDT_RESET_CAUSE, 1'b1, 32'h8000_0000, 4'h8), rsp);
    wr(WDT_RESET_CAUSE);
    wdt_io(mk(RB_MST_CC, 0, WdtBase, WDT_RESET_CAUSE, 1'b1, 32'h00FF_0002, 4'hB), rsp);  // no 2
    wr(WDT_RESET_CAUSE);
    wdt_io(mk(RB_MST_CC, 0, WdtBase, WDT_RESET_CAUSE, 1'b1, 32'h0001_0000, 4'h4), rsp);
    wr(WDT_RESET_CAUSE);
    wdt_io(mk(RB_MST_EXT, 0, WdtBase, WDT_RESET_CAUSE, 1'b0, 0, 4'hF), rsp);
    ww(WDT_STATUS, '1);
    // Watchdog resets in a row: COUNT saturates at 255.
    phase = "watchdog resets counted";
    ww(WDT_STAGE2, 32'd3);
    ww(WDT_STAGE1, 32'h0000_FFFF);
    for (int i = 0; i < 258; i++) begin
      kick();
      kr = last_tr;
      wait_reset_req(kr, 3);
      m.expire_stage2();
      soc_reset_answer();
      if (i % 64 == 5) wr(WDT_RESET_CAUSE);
    end
    wr(WDT_RESET_CAUSE);
    chk(m.reset_count() == 255, "RESET_CAUSE count saturates", $sformatf("%0d", m.reset_count()));
    // A core reset without a request is not a watchdog reset.
    phase = "core reset without a request";
    core_reset(real'($urandom_range(20, 2)) * CoreNs);
    ready_after_core_reset();
    ww(WDT_RESET_CAUSE, 32'h00FF_0000);
    read_aon_regs();
    core_reset(real'($urandom_range(20, 2)) * CoreNs);
    ready_after_core_reset();
    wr(WDT_RESET_CAUSE);
    // Stage-2 expiry while the core domain is in reset: STATUS and RESET_CAUSE record it, no
    // request and no event.
    phase = "stage-2 expiry during the core reset";
    ww(WDT_STAGE2, 32'd20);
    ww(WDT_STATUS, '1);
    ww(WDT_RESET_CAUSE, '1);
    kick();
    kr = last_tr;
    clear_irq_log();
    core_reset(40.0 * aon_ns);
    chk(rreq_rise < 0.0, "no request while the core domain is in reset", $sformatf(
        "reset_req_o rose at %0t", rreq_rise));
    ready_after_core_reset();
    m.expire_stage2();
    repeat (20) @(posedge clk_aon);
    chk((rreq_rise < 0.0) && (err_q.size() == 0) && (reset_req === 1'b0),
        "no request while the core domain is in reset", $sformatf(
        "reset_req_o rise %0t, %0d events", rreq_rise, err_q.size()));
    read_aon_regs();
    chk(m.reset_count() == 0, "no request while the core domain is in reset", "counted");
    // Lock is kept through the core reset.
    phase = "lock kept through the core reset";
    ww(WDT_STAGE2, 32'h000F_FFFF);
    ww(WDT_STATUS, '1);
    ww(WDT_RESET_CAUSE, '1);
    ww(WDT_CTRL, 32'h3);
    kick();
    core_reset(real'($urandom_range(20, 2)) * CoreNs);
    ready_after_core_reset();
    ww(WDT_CTRL, 32'h0);
    ww(WDT_STAGE1, 32'd7);
    read_aon_regs();
    phase = "always-on reset ends the lock";
    do_reset();
    read_aon_regs();
  endtask

  // Core reset alone under traffic (accesses of every kind, heartbeat-block accesses and
  // pulses, limits far above the trial's duration), at a random time and phase, for a random
  // time. An access in flight executes as a whole or not at all; heartbeats in flight set their
  // flag or are dropped; no event and no response from before the reset comes out after it;
  // the always-on registers are otherwise kept; the block works afterwards.
  task automatic dir_core_reset_traffic();
    for (int trial = 0; trial < 8; trial++) begin
      bit open;
      rb_req_t rq;
      idscp_wdt_model m_alt;
      logic [31:0] v;
      realtime t_fall;
      phase = "core reset alone under traffic";
      loose_fs = 1'b1;
      rnd_stop = 1'b0;
      rnd_quiet = 1'b1;
      ww(WDT_STAGE1, 32'd6000);
      ww(WDT_STAGE2, 32'd12000);
      ww(WDT_MONITOR, $urandom);
      ww(WDT_STATUS, '1);
      ww(WDT_CTRL, 32'h1);
      kick();
      fork
        rnd_wdt(100000);
        rnd_hb();
        rnd_pulses();
        begin
          repeat ($urandom_range(300, 20)) @(posedge clk_aon);
          #(real'($urandom_range(9999)) / 1000.0);
        end
      join_any
      disable fork;
      rnd_stop = 1'b1;
      hb_cont = '0;
      open = io_open;
      rq = io_req;
      t_fall = $realtime;
      core_reset(real'($urandom_range(40, 1)) * CoreNs);
      repeat (2) @(posedge clk_aon);
      ready_after_core_reset();
      repeat (20) @(posedge clk_aon);
      chk(err_q.size() == 0, "core reset: nothing from before the reset", $sformatf(
          "%0d err_o events", err_q.size()));
      // The access in flight: the registers show it as a whole or not at all.
      m_alt = new(N);
      m_alt.enable = m.enable;
      m_alt.lock = m.lock;
      m_alt.stage1 = m.stage1;
      m_alt.stage2 = m.stage2;
      m_alt.monitor = m.monitor;
      m_alt.flags = m.flags;
      m_alt.status = m.status;
      m_alt.reset_cause = m.reset_cause;
      if (open && rq.write) begin
        bit e;
        logic [31:0] d;
        m_alt.wdt_access(rq, e, d);
        if (m.is_kick(rq)) hist_kick_accepted(t_fall);
      end
      begin
        logic [31:0] got[5];
        logic [11:0] offs[5] = '{WDT_CTRL, WDT_STAGE1, WDT_STAGE2, WDT_MONITOR, WDT_RESET_CAUSE};
        bit eq_m;
        bit eq_alt;
        raw_rd = 1'b1;
        foreach (offs[i]) wr_v(offs[i], got[i]);
        eq_m   = 1'b1;
        eq_alt = 1'b1;
        foreach (offs[i]) begin
          if (got[i] !== m.wdt_read(offs[i])) eq_m = 1'b0;
          if (got[i] !== m_alt.wdt_read(offs[i])) eq_alt = 1'b0;
        end
        chk(eq_m || eq_alt, "core reset: the access in flight as a whole or not at all", $sformatf(
            {
              "CTRL 0x%0h STAGE1 0x%0h STAGE2 0x%0h MONITOR 0x%0h RESET_CAUSE 0x%0h",
              " (in flight: %0d %s 0x%03h)"
            },
            got[0],
            got[1],
            got[2],
            got[3],
            got[4],
            open,
            rq.write ? "write" : "read",
            rq.addr[11:0]
            ));
        if (!eq_m && eq_alt) begin
          m.enable = m_alt.enable;
          m.lock = m_alt.lock;
          m.stage1 = m_alt.stage1;
          m.stage2 = m_alt.stage2;
          m.monitor = m_alt.monitor;
          m.reset_cause = m_alt.reset_cause;
          m.status = m_alt.status;
        end
        if (!eq_m && eq_alt && m.is_kick(rq)) m.flags = '0;
      end
      // FLAGS: a heartbeat sent before the reset and still crossing may be dropped.
      wr_v(WDT_FLAGS, v);
      raw_rd = 1'b0;
      check_flag_bounds(v, t_fall, $realtime, "WDT FLAGS");
      m.flags = v[7:0];
      wr_v(WDT_STATUS, v);
      chk(v == m.status, "core reset: STATUS kept", $sformatf("0x%08h, expected 0x%08h", v, m.status
          ));
      m.status  = v;
      loose_fs  = 1'b0;
      rnd_quiet = 1'b0;
      // The block works: stage 1 after a kick.
      ww(WDT_STAGE1, 32'd30);
      ww(WDT_STAGE2, 32'h000F_FFFF);
      ww(WDT_MONITOR, {24'h0, HartMask});
      ww(WDT_CTRL, 32'h1);
      begin
        realtime ka;
        realtime kr;
        kick();
        ka = last_ta;
        kr = last_tr;
        clear_irq_log();
        wait_until(kr + 40.0 * aon_ns);
        check_stage1(ka, kr, 30, m.stage1_harts());
        m.expire_stage1();
      end
      ww(WDT_CTRL, 32'h0);
      ww(WDT_STATUS, '1);
      ww(WDT_STAGE1, 32'h0000_FFFF);
      ww(WDT_MONITOR, 32'h0);
    end
  endtask

  // Always-on reset alone (rst_aon_ni; in the product only at power-on), under WDT traffic and
  // in some trials with the reset request high: every always-on register returns to its reset
  // value, the request falls, an access outstanding at the reset is answered with error; a
  // heartbeat sent during the reset is kept and sets its flag afterwards.
  task automatic dir_aon_reset_alone();
    for (int trial = 0; trial < 6; trial++) begin
      realtime t_rel;
      logic [7:0] hb;
      phase = "always-on reset alone";
      rnd_stop = 1'b0;
      rnd_quiet = 1'b1;
      loose_fs = 1'b1;
      ww(WDT_MONITOR, {24'h0, HartMask});
      ww(WDT_STATUS, '1);
      ww(WDT_CTRL, 32'h1);
      if (trial % 2 == 1) begin
        ww(WDT_STAGE2, 32'd10);
        kick();
        wait_reset_req(last_tr, 10);
        m.expire_stage2();
      end
      ww(WDT_STAGE1, 32'd6000);
      ww(WDT_STAGE2, 32'd12000);
      fork
        rnd_wdt(100000);
        begin
          repeat ($urandom_range(200, 10)) @(posedge clk_aon);
          #(real'($urandom_range(9999)) / 1000.0);
        end
      join_any
      rnd_stop = 1'b1;
      aon_epoch++;
      aon_fall_t = $realtime;
      rst_aon_n  = 1'b0;
      m.reset();
      hb = 8'($urandom) & HartMask;
      repeat ($urandom_range(4, 1)) @(posedge clk_aon);
      for (int h = 1; h <= N; h++) if (hb[h]) hb_once[h-1] = 1'b1;
      chk(reset_req === 1'b0, "always-on reset: request cleared", "reset_req_o high");
      repeat ($urandom_range(3, 1)) @(posedge clk_aon);
      @(negedge clk_aon);
      rst_aon_n = 1'b1;
      t_rel = $realtime;
      fork
        watch_first_ready();
      join_none
      wait fork;
      disable fork;
      // Released at a falling clk_aon edge: the third rising edge comes 2.5 periods later, then
      // 3 to 4 clk_core cycles (one cycle of margin each side).
      chk(
          (first_ready_t >= t_rel + 2.5 * aon_ns + 2.0 * CoreNs) &&
              (first_ready_t <= t_rel + 2.5 * aon_ns + 5.0 * CoreNs),
          "first access after the always-on reset", $sformatf(
          "ready %0t after the release, chapter %0t..%0t",
          first_ready_t - t_rel,
          2.5 * aon_ns + 3.0 * CoreNs,
          2.5 * aon_ns + 4.0 * CoreNs
          ));
      // The always-on reset acts as a kick for the history; the heartbeats sent during the reset
      // are pending and set their flags afterwards.
      hist_reset(t_rel);
      for (int h = 1; h <= N; h++) if (hb[h]) hb_sent[h].push_back(t_rel);
      loose_fs  = 1'b0;
      rnd_quiet = 1'b0;
      wait_flags(hb, t_rel);
      read_aon_regs();
      chk(reset_req === 1'b0, "always-on reset: request cleared", "reset_req_o high");
    end
    ww(WDT_CTRL, 32'h0);
  endtask

  // ------------------------------- upsets -------------------------------------------------
  // One bit of one copy of a triplicated register, or one synchronizer stage, flipped from a
  // falling edge of its clock to the next rising edge (idscp_wdt_upset_paths.svh). Expected
  // (the chapter): the watchdog's behaviour is unchanged (the model and the bounds of every
  // check hold); a core-domain register gives exactly one voter event, in the next clk_core
  // cycle; an always-on register exactly one, 4 to 5 clk_core cycles after the clk_aon edge that
  // ends the disagreement (the voter-event crossing is idle: upsets are further apart than its
  // round trip); a synchronizer stage none, and in a quiet window no port changes.
  typedef enum int unsigned {
    UpsetAon,
    UpsetCore,
    UpsetSyncAon,
    UpsetSyncCore
  } upset_kind_e;

  localparam int unsigned NumUpsets = `IDSCP_WDT_UPSET_NUM;
  localparam int unsigned FirstSyncUpset = 42;
  localparam real UpsetGapAon = 30.0;  // clk_aon cycles from one upset to the next

  logic [1023:0] upset_val;
  bit upset_on;  // voter events are expected only while set
  realtime verr_t[$];
  int unsigned n_upsets[4];

  // Voter events: fields, and none outside the upset phase.
  always @(posedge clk_core) begin
    if ((rst_core_n === 1'b1) && mon_on && (verr.valid !== 1'b0)) begin
      chk(
          (verr.valid === 1'b1) && (verr.src == ERR_SRC_WDT_VOTER) &&
          (verr.sev == SEV_CORRECTED) && (verr.hart == '0) && (verr.addr == '0) &&
          (verr.syndrome == '0),
          "voter event fields", $sformatf(
          "valid %b src %0d sev %0d hart %0d addr 0x%08h syndrome 0x%04h",
          verr.valid,
          verr.src,
          verr.sev,
          verr.hart,
          verr.addr,
          verr.syndrome
          ));
      chk(upset_on, "no voter event without an upset", "voter event");
      verr_t.push_back($realtime);
    end
  end

  function automatic upset_kind_e upset_kind(input int unsigned idx);
    case (idx)
      `define IDSCP_WDT_UPSET(IDX, KIND, PATH) IDX: return KIND;
      `include "idscp_wdt_upset_paths.svh"
      `undef IDSCP_WDT_UPSET
      default: return UpsetAon;
    endcase
  endfunction

  function automatic string upset_name(input int unsigned idx);
    case (idx)
      `define IDSCP_WDT_UPSET(IDX, KIND, PATH) IDX: return `"PATH`";
      `include "idscp_wdt_upset_paths.svh"
      `undef IDSCP_WDT_UPSET
      default: return "?";
    endcase
  endfunction

  `define IDSCP_WDT_FLIP(SIG, CLK) \
  begin \
    @(negedge CLK); \
    upset_val = '0; \
    upset_val[$bits(u_dut.SIG)-1:0] = u_dut.SIG; \
    upset_val[bit_idx % $bits(u_dut.SIG)] = ~upset_val[bit_idx % $bits(u_dut.SIG)]; \
    force u_dut.SIG = upset_val[$bits(u_dut.SIG)-1:0]; \
    @(posedge CLK); \
    release u_dut.SIG; \
  end

  `define IDSCP_WDT_FLIP_TMR(PATH, CLK) \
  case (copy) \
    0: `IDSCP_WDT_FLIP(PATH.copy_a_q, CLK) \
    1: `IDSCP_WDT_FLIP(PATH.copy_b_q, CLK) \
    default: `IDSCP_WDT_FLIP(PATH.copy_c_q, CLK) \
  endcase

  // Flips one bit (bit_idx modulo the width) of entry idx; returns at the rising edge at which
  // the flip ends.
  task automatic inject(input int unsigned idx, input int unsigned copy,
                        input int unsigned bit_idx);
    case (idx)
      `define IDSCP_WDT_INJ_UpsetAon(PATH) `IDSCP_WDT_FLIP_TMR(PATH, clk_aon)
      `define IDSCP_WDT_INJ_UpsetCore(PATH) `IDSCP_WDT_FLIP_TMR(PATH, clk_core)
      `define IDSCP_WDT_INJ_UpsetSyncAon(PATH) `IDSCP_WDT_FLIP(PATH, clk_aon)
      `define IDSCP_WDT_INJ_UpsetSyncCore(PATH) `IDSCP_WDT_FLIP(PATH, clk_core)
      `define IDSCP_WDT_UPSET(IDX, KIND, PATH) IDX: `IDSCP_WDT_INJ_``KIND(PATH)
      `include "idscp_wdt_upset_paths.svh"
      `undef IDSCP_WDT_UPSET
      default: ;
    endcase
  endtask

  // One upset and its voter events. The synchronizer's own check (its output is its input two
  // edges earlier) does not hold for a flipped stage: assertions are off from the flip until
  // three edges later (Verilator applies $assertoff to the whole design).
  task automatic upset_one(input int unsigned idx);
    realtime t_rel;
    upset_kind_e kind;
    int n;
    int n_in;
    realtime lo;
    realtime hi;
    kind = upset_kind(idx);
    verr_t.delete();
    if ((kind == UpsetSyncAon) || (kind == UpsetSyncCore)) $assertoff;
    inject(idx, $urandom_range(2), $urandom);
    t_rel = $realtime;
    if ((kind == UpsetSyncAon) || (kind == UpsetSyncCore)) begin
      if (kind == UpsetSyncAon) repeat (3) @(posedge clk_aon);
      else repeat (3) @(posedge clk_core);
      $asserton;
    end
    n_upsets[kind]++;
    wait_until(t_rel + UpsetGapAon * aon_ns);
    n = verr_t.size();
    case (kind)
      UpsetCore: begin
        lo = t_rel + 0.5 * CoreNs;
        hi = t_rel + 1.5 * CoreNs;
      end
      UpsetAon: begin
        lo = t_rel + 3.5 * CoreNs;
        hi = t_rel + 5.5 * CoreNs;
      end
      default: begin
        lo = t_rel;
        hi = t_rel;
      end
    endcase
    n_in = 0;
    foreach (verr_t[i]) if ((verr_t[i] >= lo) && (verr_t[i] <= hi)) n_in++;
    if ((kind == UpsetSyncAon) || (kind == UpsetSyncCore)) begin
      chk(n == 0, "synchronizer flip: no voter event", $sformatf(
          "%s: %0d voter events", upset_name(idx), n));
    end else begin
      chk((n == 1) && (n_in == 1), "one-copy upset: one voter event", $sformatf(
          "%s: %0d voter events, %0d in %0t..%0t (first at %0t)",
          upset_name(
              idx
          ),
          n,
          n_in,
          lo,
          hi,
          (n > 0) ? verr_t[0] : -1.0
          ));
    end
  endtask

  // A synchronizer flip while nothing crosses: no port changes in the next 4 clk_aon plus 8
  // clk_core cycles; the FLAGS synchronizer's flip is read through back-to-back heartbeat FLAGS
  // reads, each equal to the settled flags.
  task automatic upset_quiet(input int unsigned idx);
    logic [N-1:0] irq0;
    logic rr0;
    bit changed;
    bit bad_flags;
    realtime t_end;
    string what;
    // Quiet: the crossings have completed their last handshakes.
    while (rb_ready !== 1'b1) @(posedge clk_core);
    repeat (12) @(posedge clk_aon);
    irq0 = timeout_irq;
    rr0 = reset_req;
    changed = 1'b0;
    what = "";
    bad_flags = 1'b0;
    fork
      upset_one(idx);
      begin
        @(negedge clk_core);
        t_end = $realtime + 4.0 * aon_ns + 8.0 * CoreNs;
        hb_valid = 1'b1;
        hb_req = mk(RB_MST_CC, 0, HeartbeatBase, HEARTBEAT_FLAGS, 1'b0, 0, 4'hF);
        hb_poll = 1'b1;
        hb_burst = 1'b1;
        while ($realtime < t_end) begin
          @(posedge clk_core);
          if ((timeout_irq !== irq0) || (reset_req !== rr0) || (rb_ready !== 1'b1) ||
              (rb_rsp_valid !== 1'b0) || (err.valid !== 1'b0)) begin
            if (!changed)
              what = $sformatf(
                  "at %0t: timeout_irq_o %b (was %b), reset_req_o %b, ready %b, rsp %b, err %b",
                  $realtime,
                  timeout_irq,
                  irq0,
                  reset_req,
                  rb_ready,
                  rb_rsp_valid,
                  err.valid
              );
            changed = 1'b1;
          end
          if ((hb_rsp_valid === 1'b1) && (hb_rsp.rdata !== {24'h0, m.flags})) bad_flags = 1'b1;
        end
        @(negedge clk_core);
        hb_valid = 1'b0;
        hb_poll  = 1'b0;
        @(negedge clk_core);
        hb_burst = 1'b0;
      end
    join
    chk(!changed, "synchronizer flip in a quiet window: ports unchanged", $sformatf(
        "%s: a port changed %s", upset_name(idx), what));
    chk(!bad_flags, "synchronizer flip in a quiet window: FLAGS unchanged", $sformatf(
        "%s: FLAGS read differs from 0x%02h", upset_name(idx), m.flags));
  endtask

  // Periods of the stage-1 limit with monitored harts, some flagged, register reads and
  // heartbeats; in each one synchronizer flip in a quiet window, then upsets under traffic,
  // every entry in turn. Each period ends with the stage-1 check against the model (no missed or
  // false time-out, events, interrupts), a read of every register and no reset request.
  task automatic dir_upsets();
    realtime ka;
    realtime kr;
    logic [7:0] flagged;
    int unsigned next_idx;
    int unsigned next_sync;
    int s1;
    bit traffic_done;
    phase = "upsets";
    do_reset();
    upset_on = 1'b1;
    s1 = 320;
    next_idx = 0;
    next_sync = FirstSyncUpset;
    ww(WDT_STAGE1, 32'(s1));
    ww(WDT_STAGE2, 32'h000F_FFFF);
    ww(WDT_MONITOR, {24'h0, HartMask});
    ww(WDT_CTRL, 32'h1);
    for (int round = 0; round < 12; round++) begin
      clear_irq_log();
      kick();
      ka = last_ta;
      kr = last_tr;
      flagged = 8'($urandom) & HartMask;
      for (int h = 1; h <= N; h++) if (flagged[h]) hb_once[h-1] = 1'b1;
      wait_flags(flagged, $realtime);
      repeat (4) @(posedge clk_aon);
      upset_quiet(next_sync);
      next_sync = (next_sync + 1 < NumUpsets) ? next_sync + 1 : FirstSyncUpset;
      // Under traffic: reads of the WDT block (checked exactly: nothing changes but the count)
      // and heartbeat FLAGS reads, up to some clk_aon cycles before the expiry.
      traffic_done = 1'b0;
      fork
        begin
          while ($realtime < kr + real'(s1 - 10) * aon_ns - UpsetGapAon * aon_ns) begin
            upset_one(next_idx);
            next_idx = (next_idx + 1) % NumUpsets;
          end
          traffic_done = 1'b1;
        end
        begin
          while (!traffic_done) begin
            case ($urandom_range(
                5
            ))
              0: wr(WDT_CTRL);
              1: wr(WDT_STAGE1);
              2: wr(WDT_MONITOR);
              3: wr(WDT_FLAGS);
              4: wr(WDT_RESET_CAUSE);
              default: hb_io(mk(RB_MST_CC, 0, HeartbeatBase, HEARTBEAT_FLAGS, 1'b0, 0, 4'hF));
            endcase
            repeat ($urandom_range(6)) @(posedge clk_core);
          end
        end
      join
      wait_until(kr + real'(s1 + 8) * aon_ns + aon_ns + 20.0 * CoreNs);
      check_stage1(ka, kr, s1, m.stage1_harts());
      m.expire_stage1();
      chk(rreq_rise < 0.0, "upsets: no reset request", $sformatf("rose at %0t", rreq_rise));
      read_all();
      ww(WDT_STATUS, '1);
    end
    ww(WDT_CTRL, 32'h0);
    dir_sync_edges();
    upset_on = 1'b0;
  endtask

  // Synchronizer flips on the edges of a crossing's request and acknowledge: the request stages
  // of the access crossing (clk_aon), the read-data request and the access acknowledge (clk_core)
  // flipped at a sweep of delays after the acceptance of a STAGE1 write, so that flips meet the
  // rising and the falling edge of the level they carry. Expected: the write executes once (one
  // response, within the latency bounds; the read-back equals it), no voter event.
  task automatic dir_sync_edges();
    int unsigned idx[4] = '{42, 43, 49, 51};
    logic [31:0] v;
    logic [31:0] rv;
    phase = "synchronizer flips on crossing edges";
    foreach (idx[e]) begin
      for (int k = 0; k < 10; k++) begin
        v = $urandom;
        fork
          ww(WDT_STAGE1, v);
          begin
            do @(posedge clk_core); while (!((rb_valid === 1'b1) && (rb_ready === 1'b1)));
            if (upset_kind(idx[e]) == UpsetSyncAon) repeat (k) @(posedge clk_aon);
            else repeat (8 + 2 * k) @(posedge clk_core);
            upset_one(idx[e]);
          end
        join
        wr_v(WDT_STAGE1, rv);
        chk(rv == v, "synchronizer flip on a crossing edge: the write executed once", $sformatf(
            "%s, delay %0d: STAGE1 0x%08h, written 0x%08h", upset_name(idx[e]), k, rv, v));
      end
    end
  endtask

  // ------------------------------- sequence -----------------------------------------------
  task automatic run_ratio(input real aon);
    int unsigned cv_k;
    int unsigned cv_c0;
    int unsigned cv_c1;
    int unsigned cv_f;
    rst_core_n = 1'b0;
    rst_aon_n = 1'b0;
    mon_on = 1'b0;
    aon_ns = aon;
    aon_skew = real'($urandom_range(9999)) / 1000.0;  // new random phase
    $display("tb_wdt: clk_aon %0.1f ns, clk_core %0.1f ns", aon_ns, CoreNs);
    cv_k  = cv_kick_edge[1];
    cv_c0 = cv_clear_edge[0];
    cv_c1 = cv_clear_edge[1];
    cv_f  = cv_flag_bounds;
    do_reset();
    phase = "reset values";
    read_all();
    dir_holes();
    dir_registers();
    dir_heartbeats();
    dir_stage1();
    dir_kick_at_expiry();
    dir_status_at_expiry();
    dir_limits_enable();
    dir_lock_stage2();
    rnd_phase(400);
    dir_reset_under_traffic();
    dir_reset_cause();
    dir_core_reset_traffic();
    dir_aon_reset_alone();
    dir_upsets();
    phase = "coverage";
    chk(cv_kick_edge[1] > cv_k, "coverage: a kick on the stage-1 expiry edge", $sformatf(
        "no sweep point met the edge at clk_aon %0.1f ns", aon_ns));
    chk((cv_clear_edge[0] > cv_c0) && (cv_clear_edge[1] > cv_c1),
        "coverage: STATUS clear before and after the expiry", $sformatf(
        "kept %0d, cleared %0d", cv_clear_edge[0] - cv_c0, cv_clear_edge[1] - cv_c1));
    chk(cv_flag_bounds > cv_f, "coverage: FLAGS reads under traffic", "none");
    $display("tb_wdt: clk_aon %0.1f ns: kick sweep before/on/after the edge %0d/%0d/%0d", aon_ns,
             cv_kick_edge[0], cv_kick_edge[1], cv_kick_edge[2]);
  endtask

  function automatic bit checks_ran();
    string need[$];
    bit ok;
    need = '{
        "reset values",
        "WDT response error",
        "WDT response data",
        "WDT access latency",
        "WDT error latency (no crossing)",
        "rb_req_ready_o low until the response",
        "response only for an accepted request",
        "hb_req_ready_o",
        "heartbeat response one cycle later",
        "heartbeat response error",
        "heartbeat response data",
        "heartbeat to FLAGS latency",
        "stage-1 expiry to timeout_irq_o",
        "timeout_irq_o of flagged or unmonitored harts",
        "err_o stage-1 events",
        "err_o event fields",
        "err_o stage-1 event with its timeout_irq_o",
        "err_o stage-2 event with reset_req_o",
        "timeout_irq_o rise followed by its err_o event",
        "expiry to err_o latency",
        "timeout_irq_o after the clearing response",
        "kick and expiry on one edge: events",
        "kick and expiry on one edge: count",
        "expiry after the kick",
        "STATUS clear at the expiry edge: events",
        "STATUS clear at the expiry edge: bit kept",
        "limit below the count skips the expiry",
        "disabled: nothing expires",
        "stage-2 expiry to reset_req_o",
        "reset_req_o held",
        "err_o stage-2 event",
        "reset_req_o at clk_aon edges",
        "WDT FLAGS within the heartbeat bounds",
        "heartbeat FLAGS within the heartbeat bounds",
        "STATUS read equal to timeout_irq_o",
        "reset under traffic: nothing after the reset",
        "coverage: a kick on the stage-1 expiry edge",
        "coverage: STATUS clear before and after the expiry",
        "coverage: FLAGS reads under traffic",
        "reset_req_o held until the core reset is seen",
        "RESET_CAUSE at the stage-2 expiry",
        "RESET_CAUSE count saturates",
        "first access after the core reset",
        "no second request without a kick",
        "no request while the core domain is in reset",
        "core reset: nothing from before the reset",
        "core reset: the access in flight as a whole or not at all",
        "core reset: STATUS kept",
        "always-on reset: request cleared",
        "first access after the always-on reset",
        "voter event fields",
        "one-copy upset: one voter event",
        "synchronizer flip: no voter event",
        "synchronizer flip in a quiet window: ports unchanged",
        "synchronizer flip in a quiet window: FLAGS unchanged",
        "upsets: no reset request",
        "synchronizer flip on a crossing edge: the write executed once"
    };
    ok = 1'b1;
    foreach (need[i]) begin
      if (!chk_n.exists(need[i])) begin
        $display("check category without any check: %s", need[i]);
        ok = 1'b0;
      end
    end
    return ok;
  endfunction

  initial begin
    int unsigned total;
    m = new(N);
    n_errors = 0;
    lat_acc_min = 1.0e9;
    lat_acc_max = 0.0;
    lat_hb_min = 1.0e9;
    lat_hb_max = 0.0;
    cv_flag_bounds = 0;
    reset_epoch = 0;
    cv_kick_edge = '{0, 0, 0};
    cv_clear_edge = '{0, 0};
    phase = "reset";
    // Power-on: both resets fall before the first clock edge. A reset that starts low gives no
    // falling edge, and the flops with an asynchronous reset would keep their random initial
    // values until their first clock edge.
    rst_core_n = 1'b1;
    rst_aon_n = 1'b1;
    #0.01;
    rst_core_n = 1'b0;
    rst_aon_n = 1'b0;
    rb_valid = 1'b0;
    hb_valid = 1'b0;
    rb_req = '0;
    hb_req = '0;
    hb_cont = '0;
    hb_once = '0;
    mon_on = 1'b0;
    hb_poll = 1'b0;
    loose_fs = 1'b0;
    rnd_stop = 1'b0;
    rnd_quiet = 1'b0;
    io_open = 1'b0;
    raw_rd = 1'b0;
    aon_epoch = 0;
    aon_fall_t = -1.0;
    core_fall_t = -1.0;
    n_rreq_falls = 0;
    upset_on = 1'b0;
    n_upsets = '{0, 0, 0, 0};
    hb_burst = 1'b0;
    clear_monitors();
    hist_reset(0.0);
    run_ratio(AonNs4);
    run_ratio(AonNsOdd);
    total = 0;
    $display("checks per category:");
    foreach (chk_n[key]) begin
      $display("  %9d  %s", chk_n[key], key);
      total += chk_n[key];
    end
    $display("checks: %0d", total);
    $display("latency: WDT access %0t..%0t, heartbeat to FLAGS read %0t..%0t", lat_acc_min,
             lat_acc_max, lat_hb_min, lat_hb_max);
    $display("coverage: kicks %0d, kick sweep before/on/after the edge %0d/%0d/%0d", m.n_kicks,
             cv_kick_edge[0], cv_kick_edge[1], cv_kick_edge[2]);
    $display("coverage: STATUS clear sweep kept/cleared %0d/%0d, bounded FLAGS reads %0d",
             cv_clear_edge[0], cv_clear_edge[1], cv_flag_bounds);
    $display("upsets: always-on registers %0d, core registers %0d, synchronizer stages %0d + %0d",
             n_upsets[UpsetAon], n_upsets[UpsetCore], n_upsets[UpsetSyncAon],
             n_upsets[UpsetSyncCore]);
    if (n_errors != 0) begin
      $display("mismatches per phase and check:");
      foreach (cat_n[key]) $display("  %6d  %s", cat_n[key], key);
      $display("TEST FAILED: %0d mismatches in %0d checks", n_errors, total);
      $fatal(1, "tb_wdt: mismatches");
    end
    if (!checks_ran()) begin
      $display("TEST FAILED: a check category did not run");
      $fatal(1, "tb_wdt: checks not run");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
