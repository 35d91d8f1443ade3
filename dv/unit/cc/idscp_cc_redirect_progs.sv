// idscp_cc_redirect_progs: programs of the redirect test (cc_redirect). Every redirect source of
// the control core (doc/units/ctrl_core.rst, Pipeline and hazards, Traps and interrupts, Debug)
// is taken with the fetch queue in four states, set by the code right before the redirect:
// * empty: the redirecting instruction is the first one at the target of a JAL (a redirect right
//   after another; the queue was flushed one instruction earlier);
// * half: it follows a JAL target by a TCM load and an instruction that uses the load (fetch
//   runs ahead during the two cycles of the load-use stall only);
// * full: it follows a DIV (35 cycles in execute, fetch fills the queue behind it); branches
//   then compare the DIV result;
// * full behind loads: it follows a run of four TCM loads, each used by the next instruction
//   (four load-use stalls, fetch runs ahead by about eight cycles).
// After a taken redirect lie data words that redirect or trap if executed (idscp_cc_dir_progs::
// data_words), and targets sit at varying offsets of a fetch block. Expected values come from
// the reference model (every retire record compared). Register use: x1 link and fetch-fault
// resume address, x2..x10 the program (x4 = x2 / x3 = x3 = 14, x5 to x8 temporaries, x9 a
// counter, x10 the DTCM data pointer), x11..x15 the common trap handler.
class idscp_cc_redirect_progs;

  typedef idscp_ref_pkg::idscp_rv_asm A;
  typedef logic [31:0] word_t;
  typedef enum int {
    Q_EMPTY,
    Q_HALF,
    Q_FULL,
    Q_FULL_LD
  } qstate_e;
  localparam int NumStates = 4;

  localparam word_t ItcmCode = 32'h0000_0100;
  localparam word_t ExtCode = 32'h8000_0000;
  localparam word_t Dtcm = 32'h0010_0000;
  localparam word_t ExtBlock = 32'h80;  // bytes per block of the port-switch program
  localparam word_t DenyOff = 32'h600;  // DTCM word denied by a locked PMP entry (trap program)
  localparam word_t DenyWord = 32'hDEAD_BEEF;
  // x4 = x2 / x3 = x3: the DIV of the full prefix leaves x4 equal to x3.
  localparam int unsigned DivB = 14;
  localparam int unsigned DivA = DivB * DivB;
  localparam int unsigned MstatusMpp = 32'h1800;
  localparam int unsigned LocalIrq = 16;  // mip bit of local interrupt 0
  // PMP configuration byte: locked, NA4, R and W, no X (fetch denied in M mode).
  localparam logic [7:0] PmpNa4LockedRw = 8'h93;
  // PMP configuration byte: locked, NA4, no access.
  localparam logic [7:0] PmpNa4LockedNone = 8'h90;
  // Delays (cycles from the trigger's retirement) of the interrupts and halts, so that some land
  // on the redirecting instruction, some on its target and some behind it.
  localparam int unsigned NumDelays = 6;
  localparam longint unsigned MaxCycles = 40000;

  idscp_cfg_pkg::cfg_t cfg;
  idscp_cc_dir_progs dp;
  int unsigned uid = 0;

  // Debug program: retirement pcs after which the test raises a halt request, the delay, and the
  // new dpc written before the resume (0: resume at the halted pc).
  word_t halt_pc[$];
  int unsigned halt_delay[$];
  word_t halt_dpc[$];

  function new(idscp_cfg_pkg::cfg_t cfg);
    this.cfg = cfg;
    dp = new(cfg);
  endfunction

  function string uname(string s);
    uid++;
    return $sformatf("%s_%0d", s, uid);
  endfunction

  static function string qname(qstate_e s);
    case (s)
      Q_EMPTY: return "empty";
      Q_HALF:  return "half";
      Q_FULL:  return "full";
      default: return "full_loads";
    endcase
  endfunction

  // Queue-state prefix, ending with the label r bound at the redirecting instruction.
  function void prefix(A p, qstate_e s, string r);
    case (s)
      Q_EMPTY: begin
        p.j_to(0, r);
        idscp_cc_dir_progs::data_words(p, 2);
      end
      Q_HALF: begin
        string h = uname("half");
        p.j_to(0, h);
        idscp_cc_dir_progs::data_words(p, 1);
        p.label(h);
        p.emit(A::lw(5, 10, 0));
        p.emit(A::addi(6, 5, 1));
      end
      Q_FULL: p.emit(A::div(4, 2, 3));
      default: begin
        for (int k = 0; k < 4; k++) begin
          p.emit(A::lw(5, 10, 4 * k));
          p.emit(A::add(6, 6, 5));
        end
      end
    endcase
    p.label(r);
  endfunction

  // Data words after a taken redirect, then padding (reserved halfwords) up to the target's
  // block offset, which differs by queue state.
  function void skip(A p, qstate_e s, int unsigned n = 2);
    idscp_cc_dir_progs::data_words(p, n);
    idscp_cc_dir_progs::pad_to(p, (s == Q_EMPTY) ? 4 : (s == Q_HALF) ? 2 : (s == Q_FULL) ? 6 : 0);
  endfunction

  function idscp_cc_program start(string name, word_t base = ItcmCode);
    idscp_cc_program g = dp.begin_prog(name, base);
    A p = g.code;
    // Each program needs a few thousand cycles; a runaway one fails early.
    g.max_cycles = MaxCycles;
    p.li(2, DivA);
    p.li(3, DivB);
    p.emit(A::div(4, 2, 3));
    p.li(10, Dtcm + 32'h100);
    p.emit(A::addi(9, 0, 0));
    return g;
  endfunction

  // ------------------------------------------------------------------------------ control flow
  // JAL, backward branch taken (predicted) and not taken (corrected), forward branch taken
  // (corrected) and not taken, JALR.
  function idscp_cc_program ctl(word_t base = ItcmCode);
    idscp_cc_program g = start((base == ItcmCode) ? "redirect_ctl" : "redirect_ctl_ext", base);
    A p = g.code;
    // Targets of the not-taken branches: never executed.
    p.j_to(0, "lo_over");
    p.label("bad_lo");
    idscp_cc_dir_progs::data_words(p, 4);
    p.label("lo_over");
    for (int si = 0; si < NumStates; si++) begin
      qstate_e s = qstate_e'(si);
      string   t;
      string   d;
      // JAL (decode redirect).
      t = uname("jal_t");
      prefix(p, s, uname("jal"));
      p.j_to(0, t);
      skip(p, s);
      p.label(t);
      p.emit(A::addi(9, 9, 1));
      // Backward branch taken (decode prediction confirmed in execute).
      t = uname("bwd_t");
      d = uname("bwd_d");
      p.j_to(0, {t, "_s"});
      skip(p, s, 1);
      p.label(t);
      p.emit(A::addi(9, 9, 2));
      p.j_to(0, d);
      idscp_cc_dir_progs::data_words(p, 1);
      p.label({t, "_s"});
      prefix(p, s, uname("bwd"));
      p.br(idscp_riscv_pkg::F3_BEQ, 4, 3, t);
      idscp_cc_dir_progs::data_words(p, 2);
      p.label(d);
      // Backward branch not taken (decode predicts taken, execute corrects).
      prefix(p, s, uname("bwdn"));
      p.br(idscp_riscv_pkg::F3_BNE, 4, 3, "bad_lo");
      p.emit(A::addi(9, 9, 3));
      // Forward branch taken (execute redirect).
      t = uname("fwd_t");
      prefix(p, s, uname("fwd"));
      p.br(idscp_riscv_pkg::F3_BEQ, 4, 3, t);
      skip(p, s);
      p.label(t);
      p.emit(A::addi(9, 9, 4));
      // Forward branch not taken (no redirect).
      prefix(p, s, uname("fwdn"));
      p.br(idscp_riscv_pkg::F3_BNE, 4, 3, "bad_hi");
      p.emit(A::addi(9, 9, 5));
      // JALR (execute redirect), link in x1.
      t = uname("jalr_t");
      p.la_to(7, t);
      prefix(p, s, uname("jalr"));
      p.emit(A::jalr(1, 7, 0));
      skip(p, s);
      p.label(t);
      p.emit(A::addi(9, 9, 6));
      p.emit(A::sw(9, 10, 4 * si + 16));
      p.emit(A::sw(1, 10, 4 * si + 32));
    end
    p.label("end");
    p.j_to(0, "end");
    p.label("bad_hi");
    idscp_cc_dir_progs::data_words(p, 4);
    g.finish();
    return g;
  endfunction

  // ------------------------------------------------------------------------------ compressed
  // The compressed jumps and branches: C.J, C.JAL, C.BEQZ backward taken, C.BNEZ backward not
  // taken, C.BEQZ forward taken, C.BNEZ forward not taken, C.JR, C.JALR (x8 = 0 is the branch
  // operand; the not-taken targets are data words near the block, within the C.B range).
  function idscp_cc_program rvc(word_t base = ItcmCode);
    idscp_cc_program g = start((base == ItcmCode) ? "redirect_rvc" : "redirect_rvc_ext", base);
    A p = g.code;
    p.emit(A::addi(8, 0, 0));
    for (int si = 0; si < NumStates; si++) begin
      qstate_e s = qstate_e'(si);
      string   t;
      string   lo = uname("c_lo");
      string   hi = uname("c_hi");
      p.j_to(0, {lo, "_over"});
      p.label(lo);
      idscp_cc_dir_progs::data_words(p, 2);
      p.label({lo, "_over"});
      // C.J and C.JAL (decode redirect).
      t = uname("cj_t");
      prefix(p, s, uname("cj"));
      p.cj_to(t);
      skip(p, s);
      p.label(t);
      p.emit(A::addi(9, 9, 1));
      t = uname("cjal_t");
      prefix(p, s, uname("cjal"));
      p.cjal_to(t);
      skip(p, s);
      p.label(t);
      p.emit(A::addi(9, 9, 2));
      // C.BEQZ backward taken, to code laid out before it.
      t = uname("cbb_t");
      p.cj_to({t, "_s"});
      skip(p, s, 1);
      p.label(t);
      p.emit(A::addi(9, 9, 3));
      p.j_to(0, {t, "_d"});
      idscp_cc_dir_progs::data_words(p, 1);
      p.label({t, "_s"});
      prefix(p, s, uname("cbb"));
      p.cbeqz_to(8, t);
      idscp_cc_dir_progs::data_words(p, 2);
      p.label({t, "_d"});
      // C.BNEZ backward not taken.
      prefix(p, s, uname("cbbn"));
      p.cbnez_to(8, lo);
      p.emit(A::addi(9, 9, 4));
      // C.BEQZ forward taken, C.BNEZ forward not taken.
      t = uname("cbf_t");
      prefix(p, s, uname("cbf"));
      p.cbeqz_to(8, t);
      skip(p, s);
      p.label(t);
      p.emit(A::addi(9, 9, 5));
      prefix(p, s, uname("cbfn"));
      p.cbnez_to(8, hi);
      p.emit(A::addi(9, 9, 6));
      p.j_to(0, {hi, "_over"});
      p.label(hi);
      idscp_cc_dir_progs::data_words(p, 2);
      p.label({hi, "_over"});
      // C.JR and C.JALR (execute redirect).
      t = uname("cjr_t");
      p.la_to(7, t);
      prefix(p, s, uname("cjr"));
      p.emit(A::c_jr(7));
      skip(p, s);
      p.label(t);
      p.emit(A::addi(9, 9, 7));
      t = uname("cjalr_t");
      p.la_to(7, t);
      prefix(p, s, uname("cjalr"));
      p.emit(A::c_jalr(7));
      skip(p, s);
      p.label(t);
      p.emit(A::addi(9, 9, 8));
      p.emit(A::sw(9, 10, 4 * si + 16));
      p.emit(A::sw(1, 10, 4 * si + 32));
    end
    p.label("end");
    p.j_to(0, "end");
    g.finish();
    return g;
  endfunction

  // ------------------------------------------------------------------------------ port switch
  // JALR from ITCM code to external code and back (a redirect to the other fetch port), with
  // the queue state set before each jump on both sides.
  function idscp_cc_program ports();
    idscp_cc_program g = start("redirect_ports");
    A p = g.code;
    A e = new(ExtCode);
    for (int si = 0; si < NumStates; si++) begin
      qstate_e s = qstate_e'(si);
      word_t   blk = ExtCode + ExtBlock * si;
      p.li(7, blk);
      prefix(p, s, uname("to_ext"));
      p.emit(A::jalr(1, 7, 0));
      p.emit(A::addi(9, 9, 1));
      p.emit(A::sw(9, 10, 4 * si + 16));
      while (e.here() < blk) e.half(16'h0000);
      e.emit(A::addi(9, 9, 2));
      prefix(e, s, uname("to_itcm"));
      e.emit(A::jalr(0, 1, 0));
      idscp_cc_dir_progs::data_words(e, 2);
      if (e.here() > blk + ExtBlock) $fatal(1, "redirect_ports: external block too long");
    end
    p.label("end");
    p.j_to(0, "end");
    g.finish();
    e.finish();
    g.init.load_bytes(e.base, e.bytes);
    return g;
  endfunction

  // ------------------------------------------------------------------------------ traps
  // Illegal instruction, ECALL, load access fault from a locked PMP entry (the early TCM read of
  // the denied word must not reach the register), a write of mtvec followed by a trap (which
  // goes to the new vector), MRET.
  function idscp_cc_program traps();
    idscp_cc_program g = start("redirect_trap");
    A p = g.code;
    g.init.write(Dtcm + 32'h100 + DenyOff, DenyWord, 4);
    p.li(7, (Dtcm + 32'h100 + DenyOff) >> 2);
    p.emit(A::csrrw(0, 12'h3B0, 7));
    p.li(7, 32'(PmpNa4LockedNone));
    p.emit(A::csrrw(0, 12'h3A0, 7));
    for (int si = 0; si < NumStates; si++) begin
      qstate_e s = qstate_e'(si);
      string   t;
      // Illegal instruction (all ones, 32-bit): the handler resumes after it.
      prefix(p, s, uname("ill"));
      p.word(32'hFFFF_FFFF);
      p.emit(A::addi(9, 9, 1));
      // ECALL.
      prefix(p, s, uname("ecall"));
      p.emit(A::ecall());
      p.emit(A::addi(9, 9, 2));
      // Load access fault: x8 keeps its value, then is stored.
      p.li(8, 32'h55 + si);
      prefix(p, s, uname("pmpld"));
      p.emit(A::lw(8, 10, DenyOff));
      p.emit(A::sw(8, 10, 4 * si + 64));
      p.emit(A::addi(9, 9, 3));
      // mtvec write, then ECALL: taken to the new vector, which restores mtvec.
      p.la_to(7, "alt");
      prefix(p, s, uname("mtvec"));
      p.emit(A::csrrw(0, 12'h305, 7));
      p.emit(A::ecall());
      p.emit(A::addi(9, 9, 4));
      // MRET to a target past data words (MPP set to M first).
      t = uname("mret_t");
      p.la_to(7, t);
      p.emit(A::csrrw(0, 12'h341, 7));
      p.li(8, MstatusMpp);
      p.emit(A::csrrs(0, 12'h300, 8));
      prefix(p, s, uname("mret"));
      p.emit(A::mret());
      skip(p, s);
      p.label(t);
      p.emit(A::addi(9, 9, 5));
      p.emit(A::sw(9, 10, 4 * si + 16));
    end
    p.label("end");
    p.j_to(0, "end");
    // Second vector: counts, resumes after the ECALL and restores mtvec.
    idscp_cc_dir_progs::data_words(p, 1);
    idscp_cc_dir_progs::pad_to(p, 0);  // mtvec BASE is word aligned
    p.label("alt");
    p.emit(A::addi(9, 9, 100));
    p.emit(A::csrrs(12, 12'h341, 0));
    p.emit(A::addi(12, 12, 4));
    p.emit(A::csrrw(0, 12'h341, 12));
    p.la_to(13, "trap");
    p.emit(A::csrrw(0, 12'h305, 13));
    p.emit(A::mret());
    g.finish();
    return g;
  endfunction

  // ------------------------------------------------------------------------------ fetch effects
  // FENCE.I after a store that replaces the next instruction in the ITCM (the new instruction
  // must execute), and a PMP configuration write that denies the fetch of the next instruction
  // (a locked NA4 entry without X per queue state, entries 1, 2, 3, 0: the instruction must
  // fault with cause 1, mtval = its pc; the handler resumes at x1).
  function idscp_cc_program fetch();
    idscp_cc_program g = start("redirect_fetch");
    A p = g.code;
    logic [31:0] cfg0 = '0;
    for (int si = 0; si < NumStates; si++) begin
      qstate_e s = qstate_e'(si);
      string   pt = uname("patch");
      string   dn = uname("deny");
      string   rs = uname("resume");
      p.la_to(7, pt);
      p.li(8, A::addi(5, 0, 77 + si));
      prefix(p, s, uname("fencei"));
      p.emit(A::sw(8, 7, 0));
      p.emit(A::fence_i());
      p.label(pt);
      p.emit(A::addi(5, 0, 1));
      p.emit(A::sw(5, 10, 4 * si + 16));
      // PMP entry (si + 1) mod 4 over the word after the configuration write.
      cfg0[8*((si+1)%4)+:8] = PmpNa4LockedRw;
      p.la_to(1, rs);
      p.la_to(7, dn);
      p.emit(A::srli(7, 7, 2));
      p.emit(A::csrrw(0, 12'h3B0 + (si + 1) % 4, 7));
      p.li(8, cfg0);
      prefix(p, s, uname("pmpx"));
      p.emit(A::csrrw(0, 12'h3A0, 8));
      p.label(dn);
      p.emit(A::addi(9, 9, 50));
      idscp_cc_dir_progs::data_words(p, 2);
      p.label(rs);
      p.emit(A::addi(9, 9, 1));
      p.emit(A::sw(9, 10, 4 * si + 32));
    end
    p.label("end");
    p.j_to(0, "end");
    g.finish();
    return g;
  endfunction

  // ------------------------------------------------------------------------------ interrupts
  // Local interrupt 0 (mip bit 16) raised by the bench NumDelays times per queue state, each a
  // different number of cycles after the retirement of the instruction before the prefix, so that
  // it is taken before, on and after a JAL redirect.
  function idscp_cc_program irq();
    idscp_cc_program g = start("redirect_irq");
    A p = g.code;
    string trig[$];
    p.li(7, 32'h1 << LocalIrq);
    p.emit(A::csrrw(0, 12'h304, 7));
    p.emit(A::csrrsi(0, 12'h300, 8));
    for (int d = 0; d < NumDelays; d++) begin
      for (int si = 0; si < NumStates; si++) begin
        qstate_e s = qstate_e'(si);
        string   t = uname("irq_t");
        string   tr = uname("irq_trig");
        p.label(tr);
        p.emit(A::addi(9, 9, 1));
        trig.push_back(tr);
        prefix(p, s, uname("irq_jal"));
        p.j_to(0, t);
        skip(p, s);
        p.label(t);
        for (int k = 0; k < 6; k++) p.emit(A::addi(9, 9, 1));
      end
    end
    p.emit(A::csrrci(0, 12'h300, 8));
    p.label("end");
    p.j_to(0, "end");
    g.finish();
    foreach (trig[i]) begin
      int unsigned d = i / NumStates;
      int unsigned si = i % NumStates;
      // The full state waits for the DIV: raise it while the DIV executes.
      g.add_irq(p.addr_of(trig[i]), d + ((si == Q_FULL) ? 8 : 0), LocalIrq);
    end
    return g;
  endfunction

  // ------------------------------------------------------------------------------ debug resume
  // Halt requests raised NumDelays times per queue state after the retirement of the instruction
  // before the prefix (the test drives them). At every second halt the test writes dpc with the
  // target past the block's data words before the resume, so that the resume is a redirect away
  // from the halted pc; at the others the core resumes at the halted pc.
  function idscp_cc_program dbg();
    idscp_cc_program g = start("redirect_dbg");
    A p = g.code;
    string trig[$];
    string tgt[$];
    halt_pc.delete();
    halt_delay.delete();
    halt_dpc.delete();
    for (int d = 0; d < NumDelays; d++) begin
      for (int si = 0; si < NumStates; si++) begin
        qstate_e s = qstate_e'(si);
        string   t = uname("dbg_t");
        string   tr = uname("dbg_trig");
        string   r = uname("dbg_r");
        p.label(tr);
        p.emit(A::addi(9, 9, 1));
        trig.push_back(tr);
        tgt.push_back(r);
        prefix(p, s, uname("dbg_jal"));
        p.j_to(0, t);
        skip(p, s);
        p.label(t);
        for (int k = 0; k < 4; k++) p.emit(A::addi(9, 9, 1));
        // Halts land up to here (at most one DIV, then a few instructions).
        for (int k = 0; k < 10; k++) p.emit(A::addi(8, 8, 1));
        p.j_to(0, r);
        skip(p, s, 3);
        p.label(r);
        p.emit(A::sw(9, 10, 4 * si + 16));
      end
    end
    p.label("end");
    p.j_to(0, "end");
    g.finish();
    foreach (trig[i]) begin
      halt_pc.push_back(p.addr_of(trig[i]));
      halt_delay.push_back(i / NumStates);
      halt_dpc.push_back((i % 2) ? p.addr_of(tgt[i]) : '0);
    end
    return g;
  endfunction

endclass
