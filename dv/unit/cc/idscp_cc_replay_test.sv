// idscp_cc_replay_test: the control core's use of the raw TCM word and its replay.
// The TCM responders give, one cycle before each response, the word as read and a
// non-zero-syndrome flag (TCM port chapter of the control core). In a flip range the raw word has
// one bit flipped and the flag set while the response carries the right word (a corrected
// single-bit error); a poisoned response has two bits flipped in its raw word. Every retire
// record is compared with the reference model, which sees no error at all, so a value taken from
// a flipped raw word that reached a register, a retire record, a branch, an address or a store
// is a mismatch; the final memory images are compared as well.
//   load replay: TCM loads of every size followed by their consumer at the first, second and
//   third position behind them (ALU, store data, store address, branch, JALR, multiply, a
//   second load), back-to-back loads, for raw bits in both lanes;
//   fetch replay: directed programs with every ITCM block's raw word flipped, for several bits;
//   double-bit error: a poisoned load followed at once by a store of its value, a dependent ALU
//   instruction and a load through it; the load traps, rd keeps its old value and nothing
//   derived from the raw word is stored;
//   cost: the cycles of 16 TCM load + dependent add pairs and of a 64-instruction straight-line
//   ALU block, each with and without the flips (ideal responders), against the chapter's bound
//   of 3 extra cycles per replayed load or fetch block.
class idscp_cc_replay_test extends idscp_dv_pkg::idscp_test;

  typedef idscp_ref_pkg::idscp_rv_asm A;
  typedef logic [31:0] word_t;

  localparam word_t Data = idscp_cc_dir_progs::Dtcm + 32'h200;
  localparam word_t Poison = idscp_cc_dir_progs::Dtcm + 32'h308;  // odd doubleword: poison
  localparam int unsigned CostCount = 16;
  localparam int unsigned MaxReplayCycles = 3;

  idscp_cc_env env;
  int unsigned passed = 0;
  int unsigned failed = 0;

  function new(idscp_cc_env env);
    super.new("cc_replay");
    this.env = env;
  endfunction

  // Consumers of a TCM load at distance 1..3 behind it.
  function idscp_cc_program load_prog(idscp_cc_dir_progs dp, int unsigned bit_idx);
    idscp_cc_program g = dp.begin_prog($sformatf("replay_load_bit%0d", bit_idx));
    A p = g.code;
    dp.fill(g, Data, 256, 3);
    g.init.write(Data + 32'h80, Data + 32'h10, 4);  // a pointer in the flipped area
    g.knobs.raw_flip_lo  = Data;
    g.knobs.raw_flip_hi  = Data + 32'h100;
    g.knobs.raw_flip_bit = bit_idx;
    p.li(10, Data);
    p.li(11, Data + 32'h100);  // stores go outside the flipped area
    p.li(7, 0);
    for (int unsigned d = 1; d <= 3; d++) begin
      // ALU consumer at distance d.
      p.emit(A::lw(6, 10, 4 * d));
      for (int unsigned k = 1; k < d; k++) p.emit(A::addi(8, 8, 1));
      p.emit(A::add(7, 7, 6));
      // Store data at distance d.
      p.emit(A::lw(6, 10, 16 + 4 * d));
      for (int unsigned k = 1; k < d; k++) p.emit(A::addi(8, 8, 1));
      p.emit(A::sw(6, 11, 4 * d));
      // Store and load address at distance d (the pointer word).
      p.emit(A::lw(5, 10, 32'h80));
      for (int unsigned k = 1; k < d; k++) p.emit(A::addi(8, 8, 1));
      p.emit(A::sw(7, 5, 32'h100 + 4 * d));
      p.emit(A::lw(4, 5, 0));
      p.emit(A::add(7, 7, 4));
      // Branch on the loaded value at distance d.
      p.emit(A::lw(6, 10, 48 + 4 * d));
      for (int unsigned k = 1; k < d; k++) p.emit(A::addi(8, 8, 1));
      p.br(idscp_riscv_pkg::F3_BLT, 6, 0, $sformatf("neg%0d", d));
      p.emit(A::addi(7, 7, 3));
      p.label($sformatf("neg%0d", d));
      // Multiply at distance d.
      p.emit(A::lw(6, 10, 64 + 4 * d));
      for (int unsigned k = 1; k < d; k++) p.emit(A::addi(8, 8, 1));
      p.emit(A::mul(9, 6, 7));
      p.emit(A::add(7, 7, 9));
    end
    // Sub-word loads, both lanes, and back-to-back loads.
    for (int unsigned o = 0; o < 8; o++) begin
      p.emit(A::lb(6, 10, 96 + o));
      p.emit(A::lhu(4, 10, 104 + 2 * (o % 4)));
      p.emit(A::add(7, 7, 6));
      p.emit(A::add(7, 7, 4));
    end
    p.emit(A::lw(6, 10, 120));
    p.emit(A::lw(4, 10, 124));
    p.emit(A::lw(3, 10, 128));
    p.emit(A::add(7, 6, 4));
    p.emit(A::add(7, 7, 3));
    // JALR through a loaded address (the link target word is written by the program).
    p.la_to(6, "jt");
    p.emit(A::sw(6, 11, 32'h40));
    p.emit(A::lw(6, 11, 32'h40));
    p.emit(A::jalr(0, 6, 0));
    p.emit(A::addi(7, 7, 100));  // skipped
    p.label("jt");
    p.emit(A::sw(7, 11, 0));
    dp.end_prog(g);
    return g;
  endfunction

  // A poisoned load and its consumers: the load traps (the handler resumes behind it).
  function idscp_cc_program poison_prog(idscp_cc_dir_progs dp);
    idscp_cc_program g = dp.begin_prog("replay_poison");
    A p = g.code;
    dp.fill(g, Poison - 32'h8, 32, 9);
    g.init.add_error(Poison, 8, 1'b1, 1'b1, 1'b1);
    p.li(10, Poison);
    p.li(11, idscp_cc_dir_progs::Dtcm + 32'h400);
    p.li(6, 32'h1234_5678);
    p.li(5, idscp_cc_dir_progs::Dtcm + 32'h480);
    p.emit(A::lw(6, 10, 0));
    p.emit(A::sw(6, 11, 0));  // old x6
    p.emit(A::lw(5, 10, 4));
    p.emit(A::add(7, 5, 5));  // old x5
    p.emit(A::sw(7, 11, 4));
    p.emit(A::lw(5, 10, 0));
    p.emit(A::lw(4, 5, 0));  // through the old x5
    p.emit(A::sw(4, 11, 8));
    p.emit(A::lw(6, 10, -8));  // the doubleword before: no error
    p.emit(A::sw(6, 11, 12));
    dp.end_prog(g);
    return g;
  endfunction

  // 16 load + dependent add pairs, or a 64-instruction ALU block, between the perf labels.
  function idscp_cc_program cost_prog(idscp_cc_dir_progs dp, string cls, bit flip);
    idscp_cc_program g = dp.begin_prog($sformatf("replay_cost_%s_%0d", cls, flip));
    A p = g.code;
    int unsigned n = (cls == "load") ? CostCount : 4 * CostCount;
    g.perf_class = cls;
    g.perf_count = n;
    dp.fill(g, Data, 64, 4);
    if (flip) begin
      g.knobs.raw_flip_lo = (cls == "load") ? Data : idscp_cc_dir_progs::ItcmCode;
      g.knobs.raw_flip_hi = (cls == "load") ? Data + 32'h40 : idscp_cc_dir_progs::ItcmCode +
          32'h1000;
      g.knobs.raw_flip_bit = 3;
    end
    p.li(10, Data);
    p.label("perf_begin");
    p.emit(A::addi(9, 0, 0));
    for (int unsigned i = 0; i < n; i++) begin
      if (cls == "load") begin
        p.emit(A::lw(6, 10, 4 * (i % 16)));
        p.emit(A::add(7, 6, 6));
      end else begin
        p.emit(A::add(6, 6, 1));
      end
    end
    p.label("perf_end");
    p.emit(A::addi(9, 0, 1));
    dp.end_prog(g);
    return g;
  endfunction

  task run_one(idscp_cc_program g);
    bit ok;
    env.run_program(g, 0, ok);
    if (ok) passed++;
    else failed++;
  endtask

  // Cycles between the perf labels without and with the flips; every flipped raw word the
  // responders gave (counted at the grant, dropped fetches included) may cost at most
  // MaxReplayCycles. Fetch replays may be hidden by the queue running ahead.
  task measure(idscp_cc_dir_progs dp, string cls);
    longint unsigned cyc[2];
    int unsigned flips;
    for (int f = 0; f < 2; f++) begin
      idscp_cc_program g = cost_prog(dp, cls, f[0]);
      int unsigned flips0 = env.itcm.num_raw_flips + env.dtcm.num_raw_flips;
      run_one(g);
      cyc[f] = env.sb.perf_end_cycle - env.sb.perf_begin_cycle - 1;
      flips  = env.itcm.num_raw_flips + env.dtcm.num_raw_flips - flips0;
    end
    idscp_dv_pkg::idscp_report::info(
        name, $sformatf(
        "replay cost %s: %0d cycles without, %0d with %0d flipped words", cls, cyc[0], cyc[1], flips
        ));
    if (flips == 0) begin
      idscp_dv_pkg::idscp_report::error(name, {cls, ": no raw word was flipped"});
    end else if (cyc[1] > cyc[0] + MaxReplayCycles * flips) begin
      idscp_dv_pkg::idscp_report::error(name, $sformatf(
                                        "%s: %0d extra cycles for %0d replays (bound %0d each)",
                                        cls,
                                        cyc[1] - cyc[0],
                                        flips,
                                        MaxReplayCycles
                                        ));
    end
  endtask

  virtual task run();
    idscp_cc_dir_progs dp = new(env.cfg);
    int unsigned bits[$] = '{0, 7, 31, 32, 45, 63};
    foreach (bits[i]) run_one(load_prog(dp, bits[i]));
    run_one(poison_prog(dp));
    foreach (bits[i]) begin
      idscp_cc_program g;
      g = dp.alu();
      g.name = $sformatf("replay_fetch_alu_bit%0d", bits[i]);
      g.knobs.raw_flip_lo = idscp_cc_dir_progs::ItcmCode;
      g.knobs.raw_flip_hi = idscp_cc_dir_progs::ItcmCode + 32'h4000;
      g.knobs.raw_flip_bit = bits[i];
      run_one(g);
      g = dp.branches();
      g.name = $sformatf("replay_fetch_branches_bit%0d", bits[i]);
      g.knobs.raw_flip_lo = idscp_cc_dir_progs::ItcmCode;
      g.knobs.raw_flip_hi = idscp_cc_dir_progs::ItcmCode + 32'h4000;
      g.knobs.raw_flip_bit = bits[i];
      run_one(g);
    end
    // With random back-pressure as well.
    begin
      idscp_cc_program g = load_prog(dp, 9);
      g.name = "replay_load_random";
      g.knobs.set_random_traffic();
      run_one(g);
    end
    measure(dp, "load");
    measure(dp, "alu");
  endtask

  virtual function void report();
    idscp_dv_pkg::idscp_report::info(name, $sformatf(
                                     "%0d programs passed, %0d failed", passed, failed));
    if (failed != 0 || passed == 0) begin
      idscp_dv_pkg::idscp_report::error(name, "replay programs failed");
    end
  endfunction

endclass
