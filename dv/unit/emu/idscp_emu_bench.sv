// idscp_emu_bench: cycle engine of the EMU bench. step() runs one clock cycle: at the falling
// edge it compares every output of the design with the reference model (idscp_ref_emu) and the
// chapter's timing, then drives the cycle's stimulus (idscp_emu_item) and advances the model to
// the next rising edge in the order of the chapter (threshold compare of the current count,
// register writes, injection done then injection write, intake of the registered events,
// counter increment of the events one cycle older, registered error outputs).
// Timing applied here (EMU chapter, Latency): events_i in cycle e -> input register in e + 1 ->
// record in e + 2; corrected count in e + 3; threshold flag in e + 4; err_uncorrected_o and
// err_fatal_o one cycle after the record; every register response one cycle after its request.
// Upsets (EMU chapter, Triplication): a one-copy upset requested with the stimulus of cycle u
// gives exactly one voter event on voter_err_o in cycle u + 1 (ERR_SRC_EMU_VOTER, corrected,
// other fields 0); the bench feeds voter_err_o back into events_i[ERR_PORT_EMU_VOTER] as the
// complex does, so the model takes that event on its port in cycle u + 1; nothing else changes.
class idscp_emu_bench;

  typedef idscp_ref_emu::events_t events_t;

  // A response observed on one of the two register ports.
  typedef struct {
    int unsigned cycle;
    bit inj;
    idscp_pkg::rb_rsp_t rsp;
  } obs_rsp_t;

  virtual idscp_emu_if vif;
  idscp_ref_pkg::idscp_ref_emu m;
  idscp_emu_checks chk;
  string phase;

  int unsigned cycle;
  events_t ev_q;  // the design's input register
  int unsigned inc_q[];  // corrected events per bank, registered
  bit exp_unc_q;
  bit exp_fatal_q;
  bit exp_rsp_valid;
  idscp_pkg::rb_rsp_t exp_rsp;
  string exp_rsp_what;
  bit exp_inj_valid;
  idscp_pkg::rb_rsp_t exp_inj;
  string exp_inj_what;
  bit in_reset;
  obs_rsp_t obs_q[$];
  bit irq_seen;  // irq_o as compared in the last cycle
  bit exp_voter;  // voter_err_o.valid expected in the next compared cycle
  int unsigned n_upsets;
  int unsigned n_voter_events;  // voter events seen on voter_err_o

  function new(virtual idscp_emu_if vif, idscp_emu_checks chk);
    this.vif = vif;
    this.chk = chk;
    m = new(`IDSCP_TB_CFG);
    inc_q = new[m.num_banks];
    model_reset();
    phase = "init";
  endfunction

  function void model_reset();
    m.reset();
    foreach (ev_q[p]) ev_q[p] = '0;
    foreach (inc_q[b]) inc_q[b] = 0;
    exp_unc_q = 1'b0;
    exp_fatal_q = 1'b0;
    exp_rsp_valid = 1'b0;
    exp_inj_valid = 1'b0;
    exp_voter = 1'b0;
  endfunction

  // The unit's voter event as the chapter gives it.
  function idscp_pkg::err_event_t voter_event();
    idscp_pkg::err_event_t e;
    e = '0;
    e.valid = 1'b1;
    e.src = idscp_pkg::ERR_SRC_EMU_VOTER;
    e.sev = idscp_pkg::SEV_CORRECTED;
    return e;
  endfunction

  // Idle values of every input, driven before the first cycle.
  function void drive_idle();
    vif.events = '0;
    vif.rb_req_valid = 1'b0;
    vif.rb_req = '0;
    vif.inj_req_valid = 1'b0;
    vif.inj_req = '0;
    vif.inj_done = '0;
  endfunction

  // ------------------------------------------------------------------------------ compare
  local function void compare();
    string ctx;
    ctx = $sformatf("cycle %0d phase %s", cycle, phase);
    if (!in_reset) begin
      chk.check(vif.rb_req_ready === 1'b1, "ready", {"rb_req_ready_o not 1, ", ctx});
      chk.check(vif.inj_req_ready === 1'b1, "ready", {"inj_req_ready_o not 1, ", ctx});
    end
    chk.check(vif.rb_rsp_valid === exp_rsp_valid, "rsp_valid", $sformatf(
              "EMU rsp_valid %0b expected %0b (%s), %s",
              vif.rb_rsp_valid,
              exp_rsp_valid,
              exp_rsp_what,
              ctx
              ));
    if (vif.rb_rsp_valid === 1'b1) begin
      obs_q.push_back('{cycle: cycle, inj: 1'b0, rsp: vif.rb_rsp});
      if (exp_rsp_valid) begin
        chk.check(vif.rb_rsp.error === exp_rsp.error, "rsp_error", $sformatf(
                  "EMU error %0b expected %0b (%s), %s",
                  vif.rb_rsp.error,
                  exp_rsp.error,
                  exp_rsp_what,
                  ctx
                  ));
        chk.check(vif.rb_rsp.rdata === exp_rsp.rdata, "rsp_rdata", $sformatf(
                  "EMU rdata 0x%08h expected 0x%08h (%s), %s",
                  vif.rb_rsp.rdata,
                  exp_rsp.rdata,
                  exp_rsp_what,
                  ctx
                  ));
      end
    end
    chk.check(vif.inj_rsp_valid === exp_inj_valid, "inj_rsp_valid", $sformatf(
              "INJ rsp_valid %0b expected %0b (%s), %s",
              vif.inj_rsp_valid,
              exp_inj_valid,
              exp_inj_what,
              ctx
              ));
    if (vif.inj_rsp_valid === 1'b1) begin
      obs_q.push_back('{cycle: cycle, inj: 1'b1, rsp: vif.inj_rsp});
      if (exp_inj_valid) begin
        chk.check(vif.inj_rsp.error === exp_inj.error, "inj_rsp_error", $sformatf(
                  "INJ error %0b expected %0b (%s), %s",
                  vif.inj_rsp.error,
                  exp_inj.error,
                  exp_inj_what,
                  ctx
                  ));
        chk.check(vif.inj_rsp.rdata === exp_inj.rdata, "inj_rsp_rdata", $sformatf(
                  "INJ rdata 0x%08h expected 0x%08h (%s), %s",
                  vif.inj_rsp.rdata,
                  exp_inj.rdata,
                  exp_inj_what,
                  ctx
                  ));
      end
    end
    for (int unsigned k = 0; k < m.num_inj; k++) begin
      idscp_ref_emu::inj_t e;
      e = m.inj_ctrl(k);
      chk.check(
          vif.inj[k].armed === e.armed && vif.inj[k].two === e.two &&
                32'(vif.inj[k].bit_a) === 32'(e.bit_a) && 32'(vif.inj[k].bit_b) === 32'(e.bit_b),
          "inj_o", $sformatf(
          "inj_o[%0d] armed %0b two %0b bit_a %0d bit_b %0d expected %0b %0b %0d %0d, %s",
          k,
          vif.inj[k].armed,
          vif.inj[k].two,
          vif.inj[k].bit_a,
          vif.inj[k].bit_b,
          e.armed,
          e.two,
          e.bit_a,
          e.bit_b,
          ctx
          ));
    end
    chk.check(vif.irq === m.irq(), "irq", $sformatf(
              "irq_o %0b expected %0b, %s", vif.irq, m.irq(), ctx));
    chk.check(vif.err_uncorrected === exp_unc_q, "err_uncorrected", $sformatf(
              "err_uncorrected_o %0b expected %0b, %s", vif.err_uncorrected, exp_unc_q, ctx));
    chk.check(vif.err_fatal === exp_fatal_q, "err_fatal", $sformatf(
              "err_fatal_o %0b expected %0b, %s", vif.err_fatal, exp_fatal_q, ctx));
    if (exp_voter) begin
      chk.check(vif.voter_err === voter_event(), "voter_event", $sformatf(
                "voter_err_o valid %0b src %0d sev %0d hart %0d addr 0x%08h syndrome 0x%04h, %s%s",
                vif.voter_err.valid,
                vif.voter_err.src,
                vif.voter_err.sev,
                vif.voter_err.hart,
                vif.voter_err.addr,
                vif.voter_err.syndrome,
                "expected an event of source 14, corrected, other fields 0, ",
                ctx
                ));
    end else begin
      chk.check(vif.voter_err.valid === 1'b0, "voter_event", $sformatf(
                "voter_err_o valid without an upset, %s", ctx));
    end
    if (vif.voter_err.valid === 1'b1) n_voter_events++;
    irq_seen = vif.irq;
  endfunction

  // ------------------------------------------------------------------------------ drive
  local function void drive(idscp_emu_item it);
    for (int p = 0; p < idscp_pkg::NumErrPorts; p++) vif.events[p] = it.ev[p];
    vif.rb_req_valid = it.rb_valid;
    vif.rb_req = it.rb_req;
    vif.inj_req_valid = it.inj_valid;
    vif.inj_req = it.inj_req;
    vif.inj_done = it.inj_done;
    vif.rst_n = !it.rst;
    if (it.upset && !it.rst) begin
      vif.upset_reg  = it.upset_reg;
      vif.upset_copy = it.upset_copy;
      vif.upset_bit  = it.upset_bit;
      vif.upset_stb  = !vif.upset_stb;
      n_upsets++;
    end
  endfunction

  // ------------------------------------------------------------------------------ model step
  local function string req_text(idscp_pkg::rb_req_t r);
    return $sformatf(
        "%s %s 0x%08h strb %b wdata 0x%08h",
        r.master.name(),
        r.write ? "W" : "R",
        r.addr,
        r.strb,
        r.wdata
    );
  endfunction

  local function void cover_step(idscp_emu_item it, bit rb_acc, bit inj_acc);
    int unsigned nb[];
    int unsigned bank;
    int banks_hit;
    nb = new[m.num_banks];
    foreach (nb[b]) nb[b] = 0;
    foreach (ev_q[p]) if (ev_q[p].valid) nb[m.bank_of(ev_q[p].src)]++;
    banks_hit = 0;
    foreach (nb[b]) begin
      if (nb[b] > 0) banks_hit++;
      if (nb[b] >= 2) chk.hit("same_cycle_one_bank");
      if (nb[b] >= 8) chk.hit("same_cycle_8plus_one_bank");
      if (nb[b] > 0 && m.rec[b].valid) chk.hit("event_meets_valid_record");
    end
    if (banks_hit >= 2) chk.hit("same_cycle_several_banks");
    if (rb_acc) begin
      idscp_ref_emu::reg_kind_e k;
      k = m.decode(it.rb_req.addr, bank);
      if (k == idscp_ref_emu::R_HOLE) chk.hit("emu_hole_access");
      if (it.rb_req.write && it.rb_req.master != idscp_pkg::RB_MST_CC &&
          k != idscp_ref_emu::R_HOLE) begin
        chk.hit("emu_write_not_cc");
      end
      if (it.rb_req.write && it.rb_req.master == idscp_pkg::RB_MST_CC) begin
        if (k == idscp_ref_emu::R_STATUS &&
            ((it.rb_req.strb[0] && it.rb_req.wdata[0]) ||
             (it.rb_req.strb[1] && it.rb_req.wdata[11]))) begin
          bit match;
          match = it.rb_req.strb[2] &&
              it.rb_req.wdata[idscp_ref_emu::SeqLo+:idscp_ref_emu::SeqW] == m.seq[bank];
          chk.hit(match ? "clear_matching" : "clear_stale");
          if (!it.rb_req.strb[2] &&
              it.rb_req.wdata[idscp_ref_emu::SeqLo+:idscp_ref_emu::SeqW] == m.seq[bank]) begin
            chk.hit("clear_stale_no_strobe2");
          end
          if (nb[bank] > 0)
            chk.hit(match ? "clear_matching_meets_event" : "clear_stale_meets_event");
          if (!match && !m.rec[bank].valid) chk.hit("clear_stale_record_empty");
        end
        if (k == idscp_ref_emu::R_STATUS && nb[bank] > 0) begin
          if (it.rb_req.strb[0] && it.rb_req.wdata[0] && m.rec[bank].valid) begin
            chk.hit("clear_valid_meets_event");
          end
          if (it.rb_req.strb[1] && it.rb_req.wdata[11] && m.rec[bank].overflow) begin
            chk.hit("clear_overflow_meets_event");
          end
        end
        if (k == idscp_ref_emu::R_CE_COUNT && inc_q[bank] > 0) begin
          chk.hit("count_write_meets_increment");
        end
      end
      if (!it.rb_req.write && it.rb_req.master != idscp_pkg::RB_MST_CC) chk.hit("emu_read_not_cc");
    end
    if (inj_acc && it.inj_req.write) begin
      int unsigned k;
      if (m.inj_decode(it.inj_req.addr, k) && (it.inj_done[k])) begin
        chk.hit(it.inj_req.strb[0] ? "inj_write_b0_meets_done" : "inj_write_nob0_meets_done");
      end
      if (it.inj_req.master != idscp_pkg::RB_MST_CC) chk.hit("inj_write_not_cc");
    end
    if (it.inj_done != '0) chk.hit("inj_done");
    foreach (inc_q[b]) begin
      if (int'(m.count[b]) + inc_q[b] > 16'hFFFF) chk.hit("count_saturates");
    end
    foreach (nb[b])
    if (nb[b] > 0 && m.rec[b].valid && m.rec[b].overflow) chk.hit("event_meets_overflowed_record");
    foreach (m.thr_flag[b]) if (m.thr_flag[b] && m.ctrl[b][1]) chk.hit("threshold_irq");
    if (exp_unc_q) chk.hit("uncorrected_out");
    if (exp_fatal_q) chk.hit("fatal_out");
  endfunction

  local function void model_step(idscp_emu_item it);
    bit thr[];
    bit unc_n;
    bit fatal_n;
    bit rb_acc;
    bit inj_acc;
    bit err;
    int unsigned inc_n[];
    int unsigned wraps;
    if (it.rst) begin
      if (!in_reset && (exp_rsp_valid || it.rb_valid || ev_q[0].valid))
        chk.hit("reset_under_traffic");
      in_reset = 1'b1;
      model_reset();
      return;
    end
    in_reset = 1'b0;
    rb_acc   = it.rb_valid && (vif.rb_req_ready === 1'b1);
    inj_acc  = it.inj_valid && (vif.inj_req_ready === 1'b1);
    cover_step(it, rb_acc, inj_acc);
    m.thr_compare(thr);
    unc_n = m.uncorrected();
    fatal_n = m.fatal();
    // EMU block request.
    exp_rsp_valid = rb_acc;
    if (rb_acc) begin
      exp_rsp_what = req_text(it.rb_req);
      if (it.rb_req.write) begin
        err = m.reg_write(it.rb_req.master, it.rb_req.addr, it.rb_req.strb, it.rb_req.wdata);
        exp_rsp = '{rdata: '0, error: err};
      end else begin
        exp_rsp.rdata = m.reg_read(it.rb_req.master, it.rb_req.addr, err);
        exp_rsp.error = err;
      end
    end
    // Injection block: a read sees the value of its cycle, the done pulses act before a write.
    exp_inj_valid = inj_acc;
    if (inj_acc) begin
      exp_inj_what = req_text(it.inj_req);
      if (!it.inj_req.write) begin
        exp_inj.rdata = m.inj_read(it.inj_req.master, it.inj_req.addr, err);
        exp_inj.error = err;
      end
    end
    for (int unsigned k = 0; k < m.num_inj; k++) if (it.inj_done[k]) m.inj_done(k);
    if (inj_acc && it.inj_req.write) begin
      err = m.inj_write(it.inj_req.master, it.inj_req.addr, it.inj_req.strb, it.inj_req.wdata);
      exp_inj = '{rdata: '0, error: err};
    end
    // Records: intake of the registered events after the clear; counters: registered count.
    m.apply_events(ev_q);
    wraps = m.n_seq_wraps;
    m.commit_seq();
    if (m.n_seq_wraps != wraps) chk.hit("seq_wraps");
    m.add_corrected(inc_q);
    m.set_thr_flags(thr);
    m.corrected_per_bank(ev_q, inc_n);
    inc_q = inc_n;
    for (int p = 0; p < idscp_pkg::NumErrPorts; p++) begin
      ev_q[p] = it.ev[p];
    end
    // The port of the unit's own voter event: the event of this cycle, fed back.
    ev_q[idscp_pkg::ERR_PORT_EMU_VOTER] = exp_voter ? voter_event() : '0;
    exp_voter = it.upset;
    exp_unc_q = unc_n;
    exp_fatal_q = fatal_n;
  endfunction

  // One clock cycle with the given stimulus.
  task step(idscp_emu_item it);
    @(negedge vif.clk);
    compare();
    drive(it);
    #1;
    model_step(it);
    cycle++;
  endtask

  task idle(int unsigned n);
    idscp_emu_item it;
    repeat (n) begin
      it = new();
      step(it);
    end
  endtask

  task reset(int unsigned n);
    idscp_emu_item it;
    repeat (n) begin
      it = new();
      it.rst = 1'b1;
      step(it);
    end
  endtask

endclass
