// idscp_cc_replay_redirect_test: load and fetch replays meeting every redirect source, results
// from Spike (every record) and the reference model. Each program runs in three error variants,
// each with ideal responders and again with random back-pressure and latency:
//   data: every read of the data area has a single-bit raw error in bit 12 (flag set; a JALR
//   target or branch operand taken from the raw word would differ by 4 KB or in value);
//   fetch: every ITCM fetch block has one in bit 12 (targets, wrong paths and fall-through);
//   random: half of all reads on both ports, random kinds (idscp_cc_knobs raw_rand_*);
//   poison (interrupt and debug programs): every data word uncorrectable (two bits flipped in
//   the raw copy, poison in the response; the page is a hole in Spike's memory), so that every
//   load of the sweep takes its access fault in its replay.
// Programs:
//   redirect_ctl: for a taken forward branch, a taken and a not-taken backward branch, a JAL,
//   a C.J, a JALR, an ECALL (trap and MRET), an mscratch write (refetch) and a FENCE.I: a load
//   with a raw error one, two and three instructions before it; a load right behind it (on the
//   wrong path when it is taken) and one at its target; a branch that compares a loaded value
//   with its correct value (taken only with the raw value: its target is a forbidden block,
//   check spec_fetch) and a JALR through a loaded code pointer (the raw target lies in the
//   forbidden page 0x3000..0x3FFF) at distances one to three;
//   redirect_irq: a load with a raw error (its base the destination) and its use, with a local
//   interrupt raised at delays 0..7 cycles after the instruction before the load; the vector is
//   an MRET; the interrupts taken must be the ones raised (check irqs);
//   redirect_dbg: the same sequence with a debug halt request at delays 0..7: halted within
//   HaltBound cycles of the request with ideal responders (a TCM access in flight: 4, plus 1 for
//   a replay, chapter Debug and TCM ports), cause halt request, dpc equal to the model's next pc
//   and to the pc of the first record after the resume (that record and all later ones against
//   Spike), no record while halted (check halt).
class idscp_cc_replay_redirect_test extends idscp_cc_spike_test;

  typedef idscp_ref_pkg::idscp_rv_asm A;

  localparam word_t DataArea = idscp_cc_spike_progs::Dtcm + 32'h400;
  localparam word_t StoreArea = idscp_cc_spike_progs::Dtcm + 32'h3000;  // its own page
  localparam word_t DataPage = idscp_cc_spike_progs::Dtcm;  // DataArea's page
  localparam word_t ForbidPage = 32'h0000_3000;
  localparam int unsigned FlipBit = 12;
  localparam int unsigned NumDelays = 8;
  localparam int unsigned LocalIrq = 16;
  localparam int unsigned HaltBound = 5;
  localparam int unsigned HaltBoundBp = 60;
  localparam int unsigned AccDoneCycles = 2;
  localparam int unsigned SettleCycles = 4;
  localparam int unsigned PadBytes = 128;
  localparam logic [11:0] CsrDpc = 12'h7B1;

  int unsigned uid = 0;
  int unsigned planned_exc;
  word_t ptr_words[$];  // data words that hold a code pointer, and the label
  string ptr_labels[$];
  word_t halt_pc[$];  // debug program: retirement pcs after which a halt is requested
  int unsigned halt_delay[$];
  int unsigned halts = 0;
  int unsigned worst_halt = 0;
  bit halt_stop;  // the debug program's run has ended (also when its Spike log failed)

  function new(idscp_cc_env env);
    super.new("cc_replay_redirect", env);
  endfunction

  function string uname(string s);
    uid++;
    return $sformatf("%s%0d", s, uid);
  endfunction

  // Offset from x10 (DataArea) of data word i (i < 256).
  static function int doff(int unsigned i);
    return 4 * int'(i);
  endfunction

  // Loads a code pointer to label l into r (a word of the data area).
  function void load_ptr(A p, bit [4:0] r, string l, int unsigned idx);
    ptr_words.push_back(DataArea + doff(idx));
    ptr_labels.push_back(l);
    p.emit(A::lw(r, 10, doff(idx)));
  endfunction

  function void fillers(A p, int unsigned n);
    for (int unsigned i = 0; i < n; i++) p.emit((i == 0) ? A::addi(3, 3, 5) : A::c_addi(4, 3));
  endfunction

  function void forbidden_target(A p, string t, string over);
    p.j_to(0, over);
    for (int unsigned i = 0; i < PadBytes / 4; i++) p.emit(A::addi(0, 0, 0));
    p.align(8);
    p.label(t);
    forbid_lo.push_back(p.here());
    forbid_hi.push_back(p.here() + 8);
    p.emit(A::addi(7, 7, 99));
    p.j_to(0, over);
    p.label(over);
  endfunction

  // One redirecting instruction of kind k, taken to label t when it redirects; the not-taken
  // backward branch falls through. Emits the instructions between it and t (the wrong path).
  function void redirect(A p, int unsigned k, string t, int unsigned idx);
    string back = uname("B");
    case (k)
      0: p.br(idscp_riscv_pkg::F3_BEQ, 0, 0, t);  // taken forward
      1: begin  // taken backward: a two-iteration loop whose exit jumps on
        p.emit(A::addi(8, 0, 2));
        p.label(back);
        p.emit(A::addi(8, 8, -1));
        p.br(idscp_riscv_pkg::F3_BNE, 8, 0, back);
        p.j_to(0, t);
      end
      2: begin  // not-taken backward
        p.label(back);
        p.br(idscp_riscv_pkg::F3_BNE, 0, 0, back);
        p.j_to(0, t);
      end
      3: p.j_to(0, t);
      4: p.cj_to(t);
      5: begin
        load_ptr(p, 5, t, 160 + idx / 3);  // words 160.. hold only these pointers
        p.emit(A::jalr(0, 5, 0));
      end
      6, 7, 8: begin  // writeback redirects; a load right behind, executed after them
        if (k == 6) begin
          p.emit(A::ecall());
          planned_exc++;
        end else if (k == 7) begin
          p.emit(A::csrrw(0, 12'h340, 3));
        end else begin
          p.emit(A::fence_i());
        end
        p.emit(A::lw(5, 10, doff(idx + 1)));
        p.emit(A::add(7, 7, 5));
        p.j_to(0, t);
      end
      default: ;
    endcase
    // Wrong path of a taken redirect: a load and its use (must not retire).
    p.emit(A::lw(6, 10, doff(idx + 1)));
    p.emit(A::add(7, 7, 6));
  endfunction

  function idscp_cc_program ctl_prog();
    idscp_cc_program g = sp.begin_prog("redirect_ctl");
    A p = g.code;
    int unsigned idx = 0;
    idscp_cc_spike_progs::fill(g, DataArea, 1024, 8);
    spike.map_pages.push_back(StoreArea);
    forbid_lo.push_back(ForbidPage);
    forbid_hi.push_back(ForbidPage + 32'h1000);
    planned_exc = 0;
    p.li(10, DataArea);
    p.li(9, StoreArea);
    for (int unsigned k = 0; k < 9; k++) begin
      for (int unsigned d = 1; d <= 3; d++) begin
        string t = uname("T");
        // A load d instructions before the redirect, one behind it, one at its target.
        p.emit(A::lw(6, 10, doff(idx)));
        fillers(p, d - 1);
        redirect(p, k, t, idx);
        p.label(t);
        p.emit(A::lw(4, 10, doff(idx + 2)));
        p.emit(A::add(7, 7, 4));
        p.emit(A::add(7, 7, 6));
        p.emit(A::sw(7, 9, doff(idx)));
        idx += 3;
      end
    end
    // Branch on a loaded value against its correct value, and JALR through a loaded pointer.
    for (int unsigned d = 1; d <= 3; d++) begin
      string t = uname("T");
      string o = uname("O");
      string j = uname("J");
      word_t v = DataArea + doff(idx);
      p.li(5, g.init.read(v, 4));
      p.emit(A::lw(6, 10, doff(idx)));
      fillers(p, d - 1);
      p.br(idscp_riscv_pkg::F3_BNE, 6, 5, t);
      forbidden_target(p, t, o);
      load_ptr(p, 6, j, idx + 1);
      fillers(p, d - 1);
      p.emit(A::jalr(1, 6, 0));
      p.emit(A::addi(7, 7, 55));  // skipped
      p.align(4);
      p.label(j);
      p.emit(A::sw(1, 9, doff(idx)));
      idx += 2;
    end
    p.emit(A::sw(15, 9, 0));
    sp.end_prog(g);
    return g;
  endfunction

  // The load-and-use sequence of the interrupt and debug programs: trigger pc, then a load with
  // the loaded value as its base's destination, a second load through it, and their uses.
  function void sweep_body(idscp_cc_program g, A p, int unsigned i, bit halt);
    word_t trig;
    // The base is written two instructions before the load, which is then requested early.
    p.li(6, DataArea + doff(40 + i));
    p.emit(A::addi(4, 4, 1));
    trig = p.here();
    p.emit(A::addi(3, 3, 1));  // trigger
    p.emit(A::lw(6, 6, 0));  // a pointer to the data area
    p.emit(A::lw(4, 6, 0));
    p.emit(A::add(7, 7, 4));
    p.emit(A::lw(5, 10, doff(i)));
    p.emit(A::sw(5, 9, doff(i)));
    p.emit(A::add(7, 7, 5));
    p.emit(A::sw(7, 9, doff(i + 8)));
    if (halt) begin
      halt_pc.push_back(trig);
      halt_delay.push_back(i % NumDelays);
    end else begin
      g.add_irq(trig, i % NumDelays, LocalIrq, 0);
    end
  endfunction

  function idscp_cc_program sweep_prog(bit halt);
    idscp_cc_program g = sp.begin_prog(halt ? "redirect_dbg" : "redirect_irq");
    A p = g.code;
    idscp_cc_spike_progs::fill(g, DataArea, 1024, 9);
    for (int unsigned i = 0; i < 16; i++)
    g.init.write(DataArea + doff(40 + i), DataArea + doff(100 + i), 4);
    spike.map_pages.push_back(StoreArea);
    planned_exc = 0;
    halt_pc.delete();
    halt_delay.delete();
    p.li(10, DataArea);
    p.li(9, StoreArea);
    if (!halt) idscp_cc_spike_progs::enable_irqs(p, 32'h1 << LocalIrq);
    for (int unsigned i = 0; i < 2 * NumDelays; i++) sweep_body(g, p, i, halt);
    p.emit(A::sw(15, 9, 0));
    sp.end_prog(g);
    return g;
  endfunction

  // Abstract dpc access while halted.
  task dbg_dpc(output logic [31:0] rdata);
    virtual idscp_cc_ctrl_if c = env.cvif;
    c.dbg_req.acc_valid = 1'b1;
    c.dbg_req.acc_csr   = 1'b1;
    c.dbg_req.acc_write = 1'b0;
    c.dbg_req.acc_addr  = CsrDpc;
    c.dbg_req.acc_wdata = '0;
    @(negedge c.clk_i);
    c.dbg_req.acc_valid = 1'b0;
    repeat (AccDoneCycles - 1) @(negedge c.clk_i);
    if (c.dbg_rsp.acc_done !== 1'b1 || c.dbg_rsp.acc_error !== 1'b0)
      error("halt", "dpc read failed");
    rdata = c.dbg_rsp.acc_rdata;
  endtask

  task halt_driver(bit bp);
    virtual idscp_cc_ctrl_if c = env.cvif;
    bit done[$];
    foreach (halt_pc[i]) done.push_back(1'b0);
    wait ((env.sb.enabled && !env.sb.done) || halt_stop);
    while (!env.sb.done && !halt_stop) begin
      int k = -1;
      @(negedge c.clk_i);
      if (c.rst_n !== 1'b1 || c.retire.valid !== 1'b1 || c.retire.trap) continue;
      foreach (halt_pc[i]) if (!done[i] && halt_pc[i] == c.retire.pc) k = i;
      if (k < 0) continue;
      done[k] = 1'b1;
      repeat (halt_delay[k]) @(negedge c.clk_i);
      begin
        int unsigned lat = 0;
        int unsigned recs;
        logic [31:0] dpc;
        c.dbg_req.halt_req = 1'b1;
        while (c.dbg_rsp.halted !== 1'b1 && lat < 1000) begin
          @(negedge c.clk_i);
          lat++;
        end
        c.dbg_req.halt_req = 1'b0;
        halts++;
        if (!bp && lat > worst_halt) worst_halt = lat;
        if (lat > (bp ? HaltBoundBp : HaltBound)) begin
          error("halt", $sformatf(
                "halt %0d took %0d cycles (bound %0d)", k, lat, bp ? HaltBoundBp : HaltBound));
        end
        if (c.dbg_rsp.halt_cause !== idscp_riscv_pkg::DBG_CAUSE_HALTREQ) begin
          error("halt", $sformatf("halt cause %0d", c.dbg_rsp.halt_cause));
        end
        repeat (SettleCycles) @(negedge c.clk_i);
        recs = ssb.records.size();
        dbg_dpc(dpc);
        if (!env.sb.done && dpc !== env.model.pc) begin
          error("halt", $sformatf("halt %0d: dpc 0x%08h, model next pc 0x%08h", k, dpc, env.model.pc
                ));
        end
        if (ssb.records.size() != recs) error("halt", "a record retired while halted");
        c.dbg_req.resume_req = 1'b1;
        @(negedge c.clk_i);
        c.dbg_req.resume_req = 1'b0;
        // The first record after the resume is dpc's: the instruction, or its trap (Spike logs
        // no trapping instruction, so Spike's next entry is the trap's handler then).
        while (ssb.records.size() == recs && !env.sb.done && !halt_stop) @(negedge c.clk_i);
        if (!env.sb.done && ssb.records[recs].rec.pc !== dpc) begin
          error("halt", $sformatf(
                "halt %0d: first record after the resume at 0x%08h, dpc 0x%08h",
                k,
                ssb.records[recs].rec.pc,
                dpc
                ));
        end
      end
    end
    if (last_ran)
      foreach (done[i]) begin
        if (!done[i])
          error("halt", $sformatf("halt %0d: trigger pc 0x%08h never retired", i, halt_pc[i]));
      end
  endtask

  // Sets the error variant v (0 data, 1 fetch, 2 random, 3 poison) for program g.
  function void set_variant(idscp_cc_program g, int unsigned v);
    clear_raw_knobs();
    g.knobs.raw_flip_lo = '0;
    g.knobs.raw_flip_hi = '0;
    case (v)
      0: begin
        g.knobs.raw_flip_lo = DataArea;
        g.knobs.raw_flip_hi = DataArea + 32'h400;
      end
      1: begin
        g.knobs.raw_flip_lo = idscp_cc_spike_progs::Code;
        g.knobs.raw_flip_hi = idscp_cc_spike_progs::Code + 32'h1000;
      end
      2: env.knobs.raw_rand_pct = 50;
      default: begin
        // Every data word uncorrectable: each load of the sweep takes its access fault (a hole
        // of Spike's memory), and the interrupts and halts meet the faulting replays.
        env.knobs.poison_all = 1;
        g.init.add_error(DataPage, 32'h1000, 1'b0, 1'b1, 1'b0);
        spike.holes.push_back(DataPage);
        planned_exc = 3 * 2 * NumDelays;
      end
    endcase
    g.knobs.raw_flip_bit = FlipBit;
  endfunction

  task run_variants(string kind);
    string vname[4] = '{"data", "fetch", "random", "poison"};
    for (int unsigned bp = 0; bp < 2; bp++) begin
      // The poison variant only for the sweeps (the control program jumps through loaded
      // pointers).
      for (int unsigned v = 0; v < ((kind == "ctl") ? 3 : 4); v++) begin
        idscp_cc_program g;
        bit ok;
        bit ran;
        int unsigned flips0 = env.itcm.num_raw_flips + env.dtcm.num_raw_flips;
        spike.clear_pages();
        ptr_words.delete();
        ptr_labels.delete();
        case (kind)
          "ctl":   g = ctl_prog();
          "irq":   g = sweep_prog(0);
          default: g = sweep_prog(1);
        endcase
        foreach (ptr_words[i]) g.init.write(ptr_words[i], g.code.addr_of(ptr_labels[i]), 4);
        // The forbidden targets hold only for the fixed bit of the data variant.
        if (v != 0) begin
          forbid_lo.delete();
          forbid_hi.delete();
        end
        set_variant(g, v);
        if (bp != 0) g.knobs.set_random_traffic();
        g.name = {g.name, "_", vname[v]};
        if (bp != 0) g.name = {g.name, "_bp"};
        if (kind == "dbg") begin
          halt_stop = 0;
          fork
            begin
              run_spike(g, ok);
              halt_stop = 1;
            end
            halt_driver(bp != 0);
          join
        end else begin
          run_spike(g, ok);
        end
        ran = last_ran;
        idscp_dv_pkg::idscp_report::info(name, $sformatf(
                                         "%s: %0d raw errors in the flip range, %0d flagged reads",
                                         g.name,
                                         env.itcm.num_raw_flips + env.dtcm.num_raw_flips - flips0,
                                         num_flagged_grants()
                                         ));
        if (ran && ssb.exceptions != planned_exc) begin
          error("faults", $sformatf(
                "%s: %0d exceptions taken, %0d planned", g.name, ssb.exceptions, planned_exc));
        end
        if (ran && kind == "irq" && env.sb.num_irqs != g.irq_plan.size()) begin
          error("irqs", $sformatf(
                "%s: %0d interrupts taken, %0d raised", g.name, env.sb.num_irqs, g.irq_plan.size()
                ));
        end
        clear_raw_knobs();
      end
    end
  endtask

  function int unsigned num_flagged_grants();
    int unsigned n = 0;
    foreach (env.itcm.grants[i]) if (env.itcm.grants[i].raw_err) n++;
    foreach (env.dtcm.grants[i]) if (env.dtcm.grants[i].raw_err) n++;
    return n;
  endfunction

  virtual task run();
    start_monitors();
    run_variants("ctl");
    run_variants("irq");
    run_variants("dbg");
    idscp_dv_pkg::idscp_report::info(
        name, $sformatf(
        "debug halts %0d, worst latency with ideal responders %0d", halts, worst_halt));
    if (halts == 0) error("halt", "no debug halt performed");
  endtask

endclass
