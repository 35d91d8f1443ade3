// idscp_ctq_bench: cycle engine of the CTQ bench. step() runs one clock cycle: at the falling
// edge it compares every output of the design with the reference model (idscp_ref_ctq) and the
// chapter's timing, then drives the cycle's inputs and advances the model to the next rising edge.
// Drivers and models of the requesters:
// * control-core port: requests from rb_q, each after its gap of idle cycles; a request is held
//   (valid, payload stable) until ready;
// * load-store unit hit path: in cycle c a pop of hart h in M reads peek word[0] (word[1] when
//   the hart's previous pop is in W in c) and is checked against the model; in c + 1 it is
//   committed with pop_valid_i (one per cycle); a pop in W whose word left after an abort is not
//   committed (the load-store unit does not commit an unavailable pop);
// * fast-page bus: CTQ_POP, CTQ_STATUS, HEARTBEAT and erroneous requests of random harts and
//   masters, one request per cycle on the bus; like the load-store unit, a hart has at most one
//   fast-page request outstanding (from its acceptance to its response, which names the hart)
//   and presents its next one at least fp_hart_gap cycles after that response; a hart with a
//   fast-page request outstanding makes no hit-path pop. Directed requests of hart 0 or above N
//   (never outstanding) may be queued too. Pops of available broadcast words on
//   the fast-page bus are allowed while other harts wait (the per-hart slots make that free of
//   deadlock);
// * a PUSH refused because the queue was full is presented again after a random gap (the
//   firmware's retry after the bus error) while retry_refused is set;
// * hart_cancel_i levels, short and random; upsets requested from the top module.
// Model order in one cycle (chapter): reads and views of the cycle and the full flag of the
// cycle, abort of the cycle, the fast-page responder (waiting slots and the new request; a pop
// loses to a hit-path commit that takes effect), the hit-path commit, the register write
// (CONFIG, PUSH, CMD), then the DONE transition.
class idscp_ctq_bench;

  typedef struct {
    idscp_pkg::rb_req_t req;
    int unsigned gap;
  } rb_item_t;

  virtual idscp_ctq_if vif;
  idscp_ref_ctq m;
  idscp_ctq_checks chk;
  string phase;
  int unsigned cycle;
  int unsigned n_resets;

  // Control-core port.
  rb_item_t rb_q[$];
  bit rb_cur_valid;
  idscp_pkg::rb_req_t rb_cur;
  int unsigned rb_gap;
  // Fast-page port: directed requests first (fp_q), else random ones.
  idscp_pkg::rb_req_t fp_q[$];
  bit fp_cur_valid;
  idscp_pkg::rb_req_t fp_cur;
  bit fp_busy[];  // hart has a fast-page request outstanding (accepted, not answered)
  int unsigned fp_gap[];  // cycles before the hart's next fast-page request
  int unsigned fp_acc_cycle[];  // cycle in which the hart's outstanding request was accepted
  // Load-store unit: pop in W.
  bit w_valid;
  int unsigned w_hart;
  logic [N-1:0] cancel;
  // Expectations of the next cycle.
  bit exp_rb_valid;
  idscp_pkg::rb_rsp_t exp_rb;
  string exp_rb_what;
  bit exp_fp_valid;
  idscp_pkg::fp_rsp_t exp_fp;
  string exp_fp_what;
  string fp_what[];  // per hart: text of the outstanding request
  logic [N-1:0] exp_hb;
  bit exp_err;
  bit ho_unknown[];  // hand-over level not predicted (see tb_ctq.sv)
  bit in_reset;
  int unsigned last_upset;
  int unsigned n_upsets;
  int unsigned n_hit_pops;
  int unsigned n_fp_pops;

  // Knobs.
  int unsigned pop_rate[];  // percent per cycle: hart pops on the hit path
  int unsigned fp_rate;  // percent per cycle: a new fast-page request
  int unsigned fp_pop_pct;  // shares of a new fast-page request (percent)
  int unsigned fp_status_pct;
  int unsigned fp_hb_pct;  // the rest: erroneous requests
  bit fp_avail_ok;  // broadcast: available words may be popped on the fast-page bus
  int unsigned fp_hart_gap;  // cycles from a hart's response to its next request, at least
  bit retry_refused;  // a PUSH refused on a full queue is presented again
  int unsigned idle_pop_pct;  // percent of fast-page pops by harts that get an error
  int unsigned cancel_pm;  // per mille per cycle: hart_cancel_i rises
  int unsigned upset_pm;  // per mille per cycle: one upset

  // Trace of every cycle from +ctq_trace_from=<cycle> to +ctq_trace_to=<cycle> (debug).
  int unsigned trace_from;
  int unsigned trace_to;

  function new(virtual idscp_ctq_if vif, idscp_ctq_checks chk);
    this.vif = vif;
    if (!$value$plusargs("ctq_trace_from=%d", trace_from)) trace_from = '1;
    if (!$value$plusargs("ctq_trace_to=%d", trace_to)) trace_to = '1;
    this.chk = chk;
    m = new(`IDSCP_TB_CFG);
    fp_busy = new[N];
    fp_gap = new[N];
    fp_acc_cycle = new[N];
    fp_what = new[N];
    ho_unknown = new[N];
    pop_rate = new[N];
    foreach (pop_rate[i]) pop_rate[i] = 50;
    fp_rate = 20;
    fp_pop_pct = 70;
    fp_status_pct = 15;
    fp_hb_pct = 10;
    fp_avail_ok = 1'b0;
    fp_hart_gap = 2;
    retry_refused = 1'b1;
    idle_pop_pct = 5;
    cancel_pm = 0;
    upset_pm = 0;
    phase = "init";
    bench_reset();
  endfunction

  function void bench_reset();
    m.reset();
    rb_q.delete();
    fp_q.delete();
    rb_cur_valid = 1'b0;
    rb_gap = 0;
    fp_cur_valid = 1'b0;
    foreach (fp_busy[i]) fp_busy[i] = 1'b0;
    foreach (fp_gap[i]) fp_gap[i] = 0;
    foreach (ho_unknown[i]) ho_unknown[i] = 1'b0;
    w_valid = 1'b0;
    exp_rb_valid = 1'b0;
    exp_fp_valid = 1'b0;
    exp_hb = '0;
    exp_err = 1'b0;
  endfunction

  function void drive_idle();
    vif.rb_req_valid = 1'b0;
    vif.rb_req = '0;
    vif.pop_valid = 1'b0;
    vif.pop_hart = '0;
    vif.fp_req_valid = 1'b0;
    vif.fp_req = '0;
    vif.hart_cancel = '0;
    vif.upset_req = 1'b0;
    vif.fp_hold_exp = 1'b0;
    cancel = '0;
  endfunction

  function bit rb_idle();
    return rb_q.size() == 0 && !rb_cur_valid;
  endfunction

  local function string req_text(idscp_pkg::rb_req_t r);
    return $sformatf(
        "%s hart %0d %s 0x%08h strb %b wdata 0x%08h",
        r.master.name(),
        r.hart,
        r.write ? "W" : "R",
        r.addr,
        r.strb,
        r.wdata
    );
  endfunction

  // ------------------------------------------------------------------------------ compare
  local function void compare();
    string ctx;
    idscp_pkg::err_event_t err_exp;
    ctx = $sformatf("cycle %0d phase %s", cycle, phase);
    chk.check(
        vif.rb_rsp_valid === exp_rb_valid, "rb_rsp_valid", $sformatf(
        "rb_rsp_valid %0b expected %0b (%s), %s", vif.rb_rsp_valid, exp_rb_valid, exp_rb_what, ctx
        ));
    if (vif.rb_rsp_valid === 1'b1 && exp_rb_valid) begin
      chk.check(
          vif.rb_rsp.error === exp_rb.error, "rb_rsp_error", $sformatf(
          "rb error %0b expected %0b (%s), %s", vif.rb_rsp.error, exp_rb.error, exp_rb_what, ctx));
      chk.check(vif.rb_rsp.rdata === exp_rb.rdata, "rb_rsp_rdata", $sformatf(
                "rb rdata 0x%08h expected 0x%08h (%s), %s",
                vif.rb_rsp.rdata,
                exp_rb.rdata,
                exp_rb_what,
                ctx
                ));
    end
    chk.check(
        vif.fp_rsp_valid === exp_fp_valid, "fp_rsp_valid", $sformatf(
        "fp_rsp_valid %0b expected %0b (%s), %s", vif.fp_rsp_valid, exp_fp_valid, exp_fp_what, ctx
        ));
    if (vif.fp_rsp_valid === 1'b1 && exp_fp_valid) begin
      chk.check(vif.fp_rsp.hart === exp_fp.hart, "fp_rsp_hart", $sformatf(
                "fp hart %0d expected %0d (%s), %s", vif.fp_rsp.hart, exp_fp.hart, exp_fp_what, ctx
                ));
      chk.check(
          vif.fp_rsp.error === exp_fp.error, "fp_rsp_error", $sformatf(
          "fp error %0b expected %0b (%s), %s", vif.fp_rsp.error, exp_fp.error, exp_fp_what, ctx));
      chk.check(vif.fp_rsp.rdata === exp_fp.rdata,
                exp_fp.error ? "fp_rsp_rdata_error" : "fp_rsp_rdata", $sformatf(
                "fp rdata 0x%08h expected 0x%08h (%s), %s",
                vif.fp_rsp.rdata,
                exp_fp.rdata,
                exp_fp_what,
                ctx
                ));
    end
    chk.check(vif.hb_set === exp_hb, "hb_set", $sformatf(
              "hb_set_o 0x%0h expected 0x%0h, %s", vif.hb_set, exp_hb, ctx));
    for (int unsigned h = 1; h <= N; h++) begin
      bit dst;
      logic [1:0] av;
      logic [31:0] w0;
      logic [31:0] w1;
      if (!ho_unknown[h-1]) begin
        chk.check(vif.handover_irq[h-1] === m.handover(h), "handover_irq", $sformatf(
                  "handover_irq_o[%0d] %0b expected %0b, %s",
                  h - 1,
                  vif.handover_irq[h-1],
                  m.handover(
                      h
                  ),
                  ctx
                  ));
      end
      m.peek(h, dst, av, w0, w1);
      chk.check(vif.peek[h-1].dest === dst, "peek_dest", $sformatf(
                "peek_o[%0d].dest %0b expected %0b, %s", h - 1, vif.peek[h-1].dest, dst, ctx));
      chk.check(vif.peek[h-1].avail === av, "peek_avail", $sformatf(
                "peek_o[%0d].avail %b expected %b (avail count %0d), %s",
                h - 1,
                vif.peek[h-1].avail,
                av,
                m.avail(
                    h
                ),
                ctx
                ));
      if (av[0]) begin
        chk.check(
            vif.peek[h-1].word[0] === w0, "peek_word", $sformatf(
            "peek_o[%0d].word[0] 0x%08h expected 0x%08h, %s", h - 1, vif.peek[h-1].word[0], w0, ctx
            ));
      end
      if (av[1]) begin
        chk.check(
            vif.peek[h-1].word[1] === w1, "peek_word", $sformatf(
            "peek_o[%0d].word[1] 0x%08h expected 0x%08h, %s", h - 1, vif.peek[h-1].word[1], w1, ctx
            ));
      end
    end
    chk.check(vif.done_irq === m.done_irq(), "done_irq", $sformatf(
              "done_irq_o %0b expected %0b, %s", vif.done_irq, m.done_irq(), ctx));
    err_exp = '{
        valid: exp_err,
        src: idscp_pkg::ERR_SRC_CTQ_VOTER,
        sev: idscp_pkg::SEV_CORRECTED,
        hart: '0,
        addr: '0,
        syndrome: '0
    };
    if (exp_err && vif.err.valid === 1'b1) chk.hit("upset_event");
    chk.check(vif.err.valid === exp_err, "err_valid", $sformatf(
              "err_o.valid %0b expected %0b, %s", vif.err.valid, exp_err, ctx));
    chk.check(vif.err === err_exp || in_reset, "err_fields", $sformatf(
              "err_o 0x%0h expected 0x%0h, %s", vif.err, err_exp, ctx));
  endfunction

  // ------------------------------------------------------------------------------ drive
  local function bit is_push(idscp_pkg::rb_req_t r);
    return r.write && {r.addr[11:2], 2'b00} == idscp_regmap_pkg::CTQ_PUSH;
  endfunction

  local function void drive_rb();
    if (!rb_cur_valid) begin
      if (rb_gap > 0) begin
        rb_gap--;
      end else if (rb_q.size() > 0) begin
        if (rb_q[0].gap > 0) begin
          rb_gap = rb_q[0].gap - 1;
          rb_q[0].gap = 0;
        end else begin
          rb_item_t it;
          it = rb_q.pop_front();
          rb_cur = it.req;
          rb_cur_valid = 1'b1;
        end
      end
    end
    vif.rb_req_valid = rb_cur_valid;
    if (rb_cur_valid) vif.rb_req = rb_cur;
    else
      vif.rb_req = '{
          master: idscp_pkg::RB_MST_CC,
          hart: '0,
          addr: $urandom(),
          write: 1'b1,
          strb: 4'hF,
          wdata: $urandom()
      };
  endfunction

  // Hit path: the commit of the pop in W and the choice of the pop in M.
  local function int drive_lsu();
    int cand[$];
    int h_m;
    vif.pop_valid = 1'b0;
    vif.pop_hart  = idscp_pkg::hart_id_t'($urandom());
    if (w_valid) begin
      bit dst;
      logic [1:0] av;
      logic [31:0] w0;
      logic [31:0] w1;
      m.peek(w_hart, dst, av, w0, w1);
      if (av[0]) begin
        vif.pop_valid = 1'b1;
        vif.pop_hart  = idscp_pkg::hart_id_t'(w_hart);
      end else begin
        chk.hit("lsu_w_pop_dropped_by_abort");
      end
    end
    for (int unsigned h = 1; h <= N; h++) begin
      bit dst;
      logic [1:0] av;
      logic [31:0] w0;
      logic [31:0] w1;
      if (fp_busy[h-1] || $urandom_range(99) >= pop_rate[h-1]) continue;
      m.peek(h, dst, av, w0, w1);
      if ((w_valid && vif.pop_valid && w_hart == h) ? av[1] : av[0]) cand.push_back(h);
    end
    h_m = -1;
    if (cand.size() > 0) begin
      bit dst;
      logic [1:0] av;
      logic [31:0] w0;
      logic [31:0] w1;
      bit second;
      h_m = cand[$urandom_range(cand.size()-1)];
      m.peek(h_m, dst, av, w0, w1);
      second = w_valid && vif.pop_valid && w_hart == h_m;
      if (second) chk.hit("hit_pop_back_to_back");
      chk.check(vif.peek[h_m-1].word[second] === (second ? w1 : w0), "hit_pop_data", $sformatf(
                "hart %0d pop in M reads word[%0d] 0x%08h expected 0x%08h, cycle %0d phase %s",
                h_m,
                second,
                vif.peek[h_m-1].word[second],
                second ? w1 : w0,
                cycle,
                phase
                ));
    end
    return h_m;
  endfunction

  // A hart may present a fast-page request: nothing outstanding, its gap elapsed. A request of
  // hart 0 or above N is answered with an error in the next cycle and never outstanding.
  local function bit fp_free(int unsigned h);
    if (h < 1 || h > N) return 1'b1;
    return !fp_busy[h-1] && fp_gap[h-1] == 0;
  endfunction

  local function void drive_fp(int h_m);
    foreach (fp_gap[i]) if (fp_gap[i] > 0 && !fp_busy[i]) fp_gap[i]--;
    if (!fp_cur_valid && fp_q.size() > 0) begin
      if (fp_free(fp_q[0].hart)) begin
        fp_cur = fp_q.pop_front();
        fp_cur_valid = 1'b1;
      end
    end
    if (!fp_cur_valid && fp_q.size() == 0 && $urandom_range(99) < fp_rate) begin
      int unsigned r;
      int unsigned h;
      idscp_pkg::rb_req_t q;
      r = $urandom_range(99);
      h = $urandom_range(1, N);
      q = '{
          master: idscp_pkg::RB_MST_CMP,
          hart: idscp_pkg::hart_id_t'(h),
          addr: idscp_pkg::FastPageBase,
          write: 1'b0,
          strb: 4'hF,
          wdata: $urandom()
      };
      if ($urandom_range(7) == 0) q.addr[31:11] = 21'($urandom());  // upper bits not decoded
      if (!fp_free(h)) begin
        // The hart has a request outstanding: it presents none.
      end else if (r < fp_pop_pct) begin
        bit ok;
        q.addr[10:0] = idscp_regmap_pkg::FP_CTQ_POP | 11'($urandom_range(3));
        if (int'(h) == h_m) begin
          ok = 1'b0;
        end else if (!m.dest(h) || m.exhausted(h)) begin
          ok = $urandom_range(99) < idle_pop_pct;
        end else if (m.avail(h) == 0 || !m.bcast()) begin
          ok = 1'b1;
        end else begin
          ok = fp_avail_ok;
        end
        if (ok) begin
          fp_cur = q;
          fp_cur_valid = 1'b1;
        end
      end else if (r < fp_pop_pct + fp_status_pct) begin
        q.addr[10:0] = idscp_regmap_pkg::FP_CTQ_STATUS;
        fp_cur = q;
        fp_cur_valid = 1'b1;
      end else if (r < fp_pop_pct + fp_status_pct + fp_hb_pct) begin
        q.addr[10:0] = idscp_regmap_pkg::FP_HEARTBEAT;
        q.write = 1'b1;
        fp_cur = q;
        fp_cur_valid = 1'b1;
      end else begin
        case ($urandom_range(
            4
        ))
          0: q.master = idscp_pkg::rb_master_e'($urandom_range(1) ? 0 : $urandom_range(2, 3));
          1: q.hart = $urandom_range(1) ? '0 : idscp_pkg::hart_id_t'($urandom_range(N + 1, 7));
          2: begin
            q.addr[10:0] = idscp_regmap_pkg::FP_CTQ_POP;
            q.write = 1'b1;
          end
          3: q.addr[10:0] = idscp_regmap_pkg::FP_HEARTBEAT;
          default: q.addr[10:0] = 11'(4 * $urandom_range(3, 511));
        endcase
        fp_cur = q;
        fp_cur_valid = 1'b1;
      end
    end
    if (fp_cur_valid) begin
      int unsigned hc;
      hc = fp_cur.hart;  // through an int (see model_step)
      if (hc >= 1 && hc <= N) fp_busy[hc-1] = 1'b1;
    end
    vif.fp_req_valid = fp_cur_valid;
    if (fp_cur_valid) vif.fp_req = fp_cur;
    else
      vif.fp_req = '{
          master: idscp_pkg::RB_MST_CMP,
          hart: 3'($urandom()),
          addr: $urandom(),
          write: 1'($urandom()),
          strb: 4'hF,
          wdata: $urandom()
      };
  endfunction

  local function void drive_cancel();
    for (int unsigned h = 0; h < N; h++) begin
      if (cancel[h]) begin
        if ($urandom_range(3) == 0) cancel[h] = 1'b0;
      end else if (cancel_pm != 0 && $urandom_range(999) < cancel_pm) begin
        cancel[h] = 1'b1;
      end
    end
    vif.hart_cancel = cancel;
  endfunction

  // ------------------------------------------------------------------------------ model step
  local function void trace();
    if (cycle < trace_from || cycle > trace_to) return;
    // Literal format strings only (a concatenated one is printed as a number by Verilator).
    $write("TRACE %0d: state %s level %0d to_push %0d overflow %0d slots %p ", cycle,
           m.state.name(), m.level(), m.to_push, m.overflow, m.slot);
    $display("rb %0d/%0d %s fp %0d/%0d %s pop %0d h%0d cancel %b", rb_cur_valid, vif.rb_req_ready,
             req_text(rb_cur), fp_cur_valid, vif.fp_req_ready, req_text(fp_cur), vif.pop_valid,
             vif.pop_hart, cancel);
  endfunction

  local function void model_step(int h_m, bit upset_now);
    bit acc_rb;
    bit acc_fp;
    bit abort_now;
    bit commit_eff;
    bit full_now;
    bit err;
    bit fp_decided[];
    bit first_before;
    bit loaded;
    bit waited;
    int unsigned n_wait_before;
    int unsigned n_ready;
    int unsigned src_hart;
    idscp_ref_ctq::fp_src_e src;
    idscp_ref_ctq::fp_kind_e kind;
    idscp_pkg::fp_rsp_t rsp;
    logic [7:0] hb;
    logic [31:0] w;
    fp_decided = new[N];
    acc_rb = rb_cur_valid && (vif.rb_req_ready === 1'b1);
    acc_fp = fp_cur_valid && (vif.fp_req_ready === 1'b1);
    abort_now = acc_rb && rb_cur.write && m.is_abort(rb_cur.addr, rb_cur.strb, rb_cur.wdata);
    full_now = m.full();
    exp_rb_valid = acc_rb;
    exp_fp_valid = 1'b0;
    exp_hb = '0;
    // Reads of this cycle.
    if (acc_rb) begin
      exp_rb_what = req_text(rb_cur);
      if (!rb_cur.write) begin
        exp_rb.rdata = m.reg_read(rb_cur.addr, err);
        exp_rb.error = err;
      end
    end
    // Hit-path commit of the cycle (decided on the state of the cycle).
    commit_eff = 1'b0;
    if (vif.pop_valid) begin
      bit dst;
      logic [1:0] av;
      logic [31:0] w0;
      logic [31:0] w1;
      m.peek(w_hart, dst, av, w0, w1);
      commit_eff = av[0] && !abort_now;
      if (abort_now) chk.hit("hit_commit_meets_abort");
    end
    first_before  = m.first_push_done;
    // Fast-page responder: coverage of the cycle's situation, then the model.
    n_wait_before = 0;
    foreach (m.slot[i]) if (m.slot[i] != idscp_ref_ctq::SLOT_EMPTY) n_wait_before++;
    if (n_wait_before >= 2) chk.hit("fp_slots_two_waiting");
    if (n_wait_before == N) chk.hit("fp_slots_all_waiting");
    kind = idscp_ref_ctq::FP_ERROR;
    if (acc_fp) begin
      int unsigned hc;
      kind = m.fp_decode(fp_cur);
      // The hart through an int: an array index that is an expression of a packed struct field
      // is not written by the simulator (Verilator 5.052).
      hc   = fp_cur.hart;
      if (hc >= 1 && hc <= N) begin
        fp_what[hc-1] = req_text(fp_cur);
        fp_acc_cycle[hc-1] = cycle;
      end
      if (n_wait_before > 0) chk.hit("fp_request_beside_waiting_pop");
      case (kind)
        idscp_ref_ctq::FP_STATUS: begin
          chk.hit("fp_status");
          if (abort_now) chk.hit("fp_status_meets_abort");
        end
        idscp_ref_ctq::FP_HEARTBEAT: chk.hit("fp_heartbeat");
        idscp_ref_ctq::FP_ERROR: chk.hit("fp_bad_request");
        default: begin
          int unsigned h;
          h = fp_cur.hart;
          if (commit_eff && m.avail(h) > 0) chk.hit("fp_new_pop_meets_commit");
          if (cancel[h-1] && m.dest(h)) chk.hit("cancel_new_pop");
          if (abort_now) chk.hit("abort_new_pop");
        end
      endcase
    end
    for (int unsigned h = 1; h <= N; h++) begin
      if (m.slot[h-1] != idscp_ref_ctq::SLOT_WAIT) continue;
      if (commit_eff) chk.hit("fp_wait_meets_commit");
      if (cancel[h-1]) chk.hit("cancel_waiting_pop");
      if (abort_now) chk.hit("abort_waiting_pop");
    end
    for (int unsigned g = 1; g <= N; g++) begin
      chk.check(m.slot[g-1] == idscp_ref_ctq::SLOT_EMPTY || fp_busy[g-1], "bench_fp_busy",
                $sformatf(
                "hart %0d: slot %s without an outstanding request, cycle %0d",
                g,
                m.slot[g-1].name(),
                cycle
                ));
    end
    loaded = m.fp_cycle(acc_fp, fp_cur, abort_now, 8'(cancel), commit_eff, rsp, hb, src, src_hart,
                        n_ready, waited);
    if (n_ready >= 2) chk.hit("fp_slots_round_robin");
    if (n_ready >= 1 && loaded && src == idscp_ref_ctq::FPR_NEW) chk.hit("fp_slot_behind_new");
    foreach (m.slot[i]) if (m.slot[i] == idscp_ref_ctq::SLOT_ERROR) chk.hit("fp_slot_error_kept");
    exp_hb = hb[N-1:0];
    if (waited) begin
      chk.hit("fp_pop_waits");
    end
    if (loaded) begin
      int unsigned h;
      h = src_hart;
      exp_fp_valid = 1'b1;
      exp_fp = rsp;
      if (h >= 1 && h <= N) begin
        exp_fp_what = src == idscp_ref_ctq::FPR_SLOT ? {"waiting ", fp_what[h-1]} : fp_what[h-1];
        // Another hart's request accepted earlier is still outstanding: out of order.
        for (int unsigned g = 1; g <= N; g++) begin
          if (g != h && fp_busy[g-1] && fp_acc_cycle[g-1] < fp_acc_cycle[h-1]) begin
            chk.hit("fp_response_out_of_order");
          end
        end
        fp_busy[h-1] = 1'b0;
        fp_gap[h-1]  = fp_hart_gap;
      end else begin
        exp_fp_what = req_text(fp_cur);
      end
      if (src == idscp_ref_ctq::FPR_SLOT || kind == idscp_ref_ctq::FP_POP) begin
        if (h >= 1 && h <= N) fp_decided[h-1] = 1'b1;
        if (rsp.error) begin
          chk.hit("fp_pop_error");
          if (h >= 1 && h <= N && m.exhausted(h)) begin
            chk.hit("fp_pop_exhausted");
            if (!m.bcast()) chk.hit("fp_pop_exhausted_shared");
          end
        end else begin
          n_fp_pops++;
          chk.hit(src == idscp_ref_ctq::FPR_SLOT ? "fp_waiting_pop_takes" : "fp_pop_takes");
        end
      end
    end
    if (vif.pop_valid) begin
      if (m.commit_pop(w_hart, abort_now, w)) n_hit_pops++;
    end
    // Register write.
    if (acc_rb && rb_cur.write) begin
      logic [11:0] off;
      bit ovf_before;
      off = {rb_cur.addr[11:2], 2'b00};
      ovf_before = m.overflow;
      if (off == idscp_regmap_pkg::CTQ_CONFIG && m.state == idscp_ref_ctq::ST_ACTIVE) begin
        chk.hit("config_while_active");
      end
      if (off == idscp_regmap_pkg::CTQ_CMD && abort_now && m.state == idscp_ref_ctq::ST_ACTIVE &&
          m.bcast()) begin
        chk.hit("abort_mid_broadcast");
      end
      err = m.reg_write(rb_cur.addr, rb_cur.strb, rb_cur.wdata, full_now);
      exp_rb = '{rdata: '0, error: err};
      if (off == idscp_regmap_pkg::CTQ_CONFIG && !err) begin
        foreach (ho_unknown[i]) ho_unknown[i] = 1'b0;
        if (ovf_before) chk.hit("config_keeps_overflow");
      end
      if (off == idscp_regmap_pkg::CTQ_PUSH && err) begin
        if (m.last_push_full) begin
          chk.hit("push_full_refused");
          if (m.level() < m.entries) chk.hit("push_full_meets_pop");
          if (ovf_before) chk.hit("push_full_overflow_set");
          if (retry_refused) begin
            rb_item_t it;
            it.req = rb_cur;
            it.gap = $urandom_range(3);
            rb_q.push_front(it);
            chk.hit("push_retried");
          end
        end else begin
          chk.hit("push_error");
        end
      end
      if (off == idscp_regmap_pkg::CTQ_CMD && ovf_before && !m.overflow) begin
        chk.hit(abort_now ? "abort_clears_overflow" : "cmd_clears_overflow");
      end
    end
    if (!first_before && m.first_push_done) begin
      foreach (fp_decided[i]) begin
        if (fp_decided[i] && m.config_q[i+1]) begin
          ho_unknown[i] = 1'b1;
          chk.hit("first_push_meets_pop_answer");
        end
      end
    end
    if (abort_now) foreach (ho_unknown[i]) ho_unknown[i] = 1'b0;
    begin
      bit was_active;
      was_active = m.state == idscp_ref_ctq::ST_ACTIVE;
      m.end_cycle();
      if (was_active && m.state == idscp_ref_ctq::ST_DONE) chk.hit("progress_transfer_done");
    end
    if (m.state != idscp_ref_ctq::ST_ACTIVE) foreach (ho_unknown[i]) ho_unknown[i] = 1'b0;
    // Bookkeeping of the ports.
    if (acc_rb) rb_cur_valid = 1'b0;
    if (acc_fp) fp_cur_valid = 1'b0;
    w_valid = h_m >= 0;
    w_hart  = h_m >= 0 ? h_m : 0;
    exp_err = upset_now;
  endfunction

  // One clock cycle. rst: hold rst_ni low in this cycle.
  task step(bit rst = 1'b0);
    int h_m;
    bit upset_now;
    @(negedge vif.clk);
    compare();
    if (rst) begin
      if (!in_reset && (!rb_idle() || m.state == idscp_ref_ctq::ST_ACTIVE)) begin
        chk.hit("reset_under_traffic");
      end
      drive_idle();
      vif.rst_n = 1'b0;
      in_reset  = 1'b1;
      if (cycle > 0) n_resets++;
      bench_reset();
      cycle++;
      return;
    end
    vif.rst_n = 1'b1;
    in_reset  = 1'b0;
    drive_rb();
    h_m = drive_lsu();
    drive_fp(h_m);
    drive_cancel();
    upset_now = 1'b0;
    if (upset_pm != 0 && cycle >= last_upset + 2 && $urandom_range(999) < upset_pm) begin
      vif.upset_idx = $urandom();
      vif.upset_copy = $urandom_range(2);
      vif.upset_bit = $urandom();
      vif.upset_req = 1'b1;
      upset_now = 1'b1;
      last_upset = cycle;
      n_upsets++;
    end
    #1;
    // rb_req_ready_o is constant 1; fp_req_ready_o is 0 exactly for a request of a hart whose
    // slot is not EMPTY, and for every request in the cycle after a ready slot was passed over
    // (checked for the request on the bus, valid or not).
    vif.fp_hold_exp = m.fp_hold;
    if (m.fp_hold && fp_cur_valid) begin
      int unsigned hc;
      hc = fp_cur.hart;
      chk.hit("fp_requests_held");
      if (hc < 1 || hc > N) chk.hit("fp_held_bad_hart");
    end
    chk.check(vif.rb_req_ready === 1'b1, "rb_ready", $sformatf(
              "rb_req_ready_o %0b expected 1 (%s, level %0d), cycle %0d phase %s",
              vif.rb_req_ready,
              req_text(
                  rb_cur
              ),
              m.level(),
              cycle,
              phase
              ));
    chk.check(vif.fp_req_ready === m.fp_ready(vif.fp_req.hart), "fp_ready", $sformatf(
              "fp_req_ready_o %0b expected %0b (request of hart %0d, slots %p), cycle %0d phase %s",
              vif.fp_req_ready,
              m.fp_ready(
                  vif.fp_req.hart
              ),
              vif.fp_req.hart,
              m.slot,
              cycle,
              phase
              ));
    trace();
    model_step(h_m, upset_now);
    cycle++;
  endtask

  task idle(int unsigned n);
    repeat (n) step();
  endtask

  task reset(int unsigned n);
    repeat (n) step(1'b1);
  endtask

endclass
