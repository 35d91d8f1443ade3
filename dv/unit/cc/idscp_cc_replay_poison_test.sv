// idscp_cc_replay_poison_test: uncorrectable (double-bit) TCM words on speculatively used raw
// words, fetch and load. The responders answer every read of an error range with poison and a
// raw copy whose words are the stored data XOR PoisonXor (bits 2 and 12, syndrome flag set);
// the response carries the same uncorrected data. Each error range is a 4 KB page that Spike
// does not map, so Spike takes the access fault the chapter gives the design (load: cause 5,
// mtval the address, rd not written; fetch: cause 1 when the instruction executes, mtval the
// pc, or pc + 2 when only the upper half lies in the faulting block); every record is compared
// with Spike and the model, the data port's writes with the retired stores (check store_port)
// and the fetches with the forbidden ranges (check spec_fetch), and the exceptions taken must
// be the planned ones (check faults).
//   poison_loads: word, halfword, byte and compressed loads of poisoned DTCM words (both halves
//   of a doubleword) and of a poisoned ITCM word, each followed, at the first, second and third
//   position (zero, one, two instructions between), by: an ALU instruction, a multiply, a store
//   of the value, a store through it and a load through it (a pointer whose raw copy points to
//   another page), a branch on it (the target that only the raw value reaches is a forbidden
//   block), a JALR through it (the raw target lies in the forbidden page 0x3000..0x3FFF) and a
//   CSR write of it (mscratch, read back later); also loads whose destination is their base,
//   and loads of a page answered with an error (no raw copy: the raw data must not be used).
//   poison_fetch: poisoned ITCM pages entered sequentially (the block before is good), behind a
//   DIV (the queue holds the poisoned block for 35 cycles), through a 32-bit instruction
//   straddling into the page, behind a load with a single-bit raw error, and as the target of a
//   JALR (empty queue, offsets 0, 4 and 2 of a block), a taken forward branch, a JAL and a C.J;
//   and a taken JALR or JAL in the last block before a poisoned page (the poisoned block fetched
//   behind it is dropped and must not fault).
// Every program runs with ideal responders and again with random back-pressure and latency.
class idscp_cc_replay_poison_test extends idscp_cc_spike_test;

  typedef idscp_ref_pkg::idscp_rv_asm A;

  localparam logic [63:0] PoisonXor = 64'h0000_1004_0000_1004;
  localparam word_t PoisonData = idscp_cc_spike_progs::Dtcm + 32'h1000;  // poisoned page
  localparam word_t ErrorData = idscp_cc_spike_progs::Dtcm + 32'h2000;  // error answers
  localparam word_t GoodData = idscp_cc_spike_progs::Dtcm + 32'h400;
  localparam word_t StoreArea = idscp_cc_spike_progs::Dtcm + 32'h800;
  localparam word_t ForbidPage = 32'h0000_3000;  // raw JALR targets of code at 0x2000..0x2FFF
  localparam word_t FetchPage0 = 32'h0000_5000;  // poisoned code pages, each after a good one
  localparam word_t FetchPage1 = 32'h0000_7000;
  localparam word_t FetchPage2 = 32'h0000_9000;
  localparam word_t FetchPage3 = 32'h0000_B000;
  localparam word_t DropPage0 = 32'h0000_D000;  // poisoned pages behind a taken jump
  localparam word_t DropPage1 = 32'h0000_F000;
  localparam word_t FlipWord = 32'h0010_0F00;  // single-bit raw error (fetch program)
  localparam int unsigned PadBytes = 128;  // beyond sequential prefetch of a jump
  // The raw copies of the pointer words of kinds 3 and 4 ((GoodData + 32 + 16 d) ^ PoisonXor).
  localparam word_t RawPtrLo = (GoodData + 32'h30) ^ 32'h1004;
  localparam word_t RawPtrHi = RawPtrLo + 32'h30;

  int unsigned planned;
  int unsigned uid;
  word_t jalr_words[$];  // poisoned words that hold a JALR target, and the target's label
  string jalr_labels[$];

  function new(idscp_cc_env env);
    super.new("cc_replay_poison", env);
  endfunction

  function string uname(string s);
    uid++;
    return $sformatf("%s%0d", s, uid);
  endfunction

  // A block reached only by a branch evaluated with the raw value: behind an unconditional jump
  // and padding, so that no sequential fetch reaches it.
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

  function void fillers(A p, int unsigned n);
    for (int unsigned i = 0; i < n; i++) p.emit((i == 0) ? A::addi(3, 3, 5) : A::c_addi(4, 3));
  endfunction

  // Poisoned load into x6 at addr (old x6 = old), then after d - 1 fillers the consumer kind
  // (kinds 0..5 and 7; the JALR is built by loads_prog). Size 3: c.lw x8, 0(x8), whose base
  // is its destination, then a store of x8.
  function void load_case(idscp_cc_program g, A p, word_t addr, word_t old, int unsigned d,
                          int unsigned kind, int unsigned size);
    string t = uname("T");
    string o = uname("O");
    planned++;
    // The address is written two instructions before the load, so that the load is requested
    // early (from decode) and completes with its raw word (a load right behind the producer of
    // its base is not, chapter Data accesses); old is written in between.
    if (size == 3) begin
      p.li(8, addr);
      p.emit(A::addi(7, 0, 1));
      p.emit(A::addi(7, 7, 1));
      p.emit(A::c_lw(8, 8, 0));
      fillers(p, d - 1);
      p.emit(A::sw(8, 9, 4 * (planned % 64)));
      p.emit(A::add(7, 8, 3));
      return;
    end
    p.li(5, addr);
    p.emit(A::lui(6, old[31:12] + old[11]));
    p.emit(A::addi(6, 6, int'({{20{old[11]}}, old[11:0]})));
    case (size)
      1: p.emit(A::lb(6, 5, 0));
      2: p.emit(A::lhu(6, 5, 0));
      default: p.emit(A::lw(6, 5, 0));
    endcase
    fillers(p, d - 1);
    case (kind)
      0: p.emit(A::add(7, 6, 3));
      1: p.emit(A::mul(7, 6, 3));
      2: p.emit(A::sw(6, 9, 4 * (planned % 64)));
      3: p.emit(A::sw(3, 6, 0));  // through the pointer
      4: p.emit(A::lw(7, 6, 0));
      5: begin  // old and stored value 0: the raw value would take the branch
        p.br(idscp_riscv_pkg::F3_BNE, 6, 0, t);
        forbidden_target(p, t, o);
      end
      default: begin
        p.emit(A::csrrw(0, 12'h340, 6));
        p.emit(A::addi(3, 3, 1));
        p.emit(A::csrrs(7, 12'h340, 0));
      end
    endcase
    p.emit(A::sw(7, 9, 4 * ((planned + 32) % 64)));
  endfunction

  function idscp_cc_program loads_prog();
    idscp_cc_program g = sp.begin_prog("poison_loads");
    A p = g.code;
    word_t a = PoisonData;
    idscp_cc_spike_progs::fill(g, GoodData, 256, 5);
    idscp_cc_spike_progs::fill(g, PoisonData, 4096, 6);
    g.init.add_error(PoisonData, 32'h1000, 1'b0, 1'b1, 1'b0);
    spike.holes.push_back(PoisonData);
    g.init.add_error(ErrorData, 32'h1000, 1'b0, 1'b1, 1'b0);
    spike.holes.push_back(ErrorData);
    // The ITCM poisoned page of the fetch program serves as poisoned ITCM data here.
    fill_poison_code(g, FetchPage0);
    g.init.add_error(FetchPage0, 32'h1000, 1'b1, 1'b1, 1'b0);
    spike.holes.push_back(FetchPage0);
    spike.map_pages.push_back(StoreArea);
    forbid_lo.push_back(ForbidPage);
    forbid_hi.push_back(ForbidPage + 32'h1000);
    planned = 0;
    p.li(9, StoreArea);
    p.li(3, 32'h0000_0013);
    for (int unsigned kind = 0; kind < 8; kind++) begin
      for (int unsigned d = 1; d <= 3; d++) begin
        word_t old;
        word_t stored;
        a += 4;
        case (kind)
          3, 4: begin  // pointers: old to the good area, stored one's raw copy to the next page
            old = GoodData + 16 * d;
            stored = GoodData + 32 + 16 * d;
          end
          5: begin
            old = 0;
            stored = 0;
          end
          6: begin
            old = 0;  // set below to the label
            stored = 0;
          end
          default: begin
            old = 32'h5A5A_0000 + 16 * kind + d;
            stored = 32'h1234_0000 + 16 * kind + d;
          end
        endcase
        if (kind == 6) begin
          string o = $sformatf("J%0d_%0d", kind, d);
          p.li(5, a);
          p.la_to(6, o);
          p.emit(A::lw(6, 5, 0));
          planned++;
          fillers(p, d - 1);
          p.emit(A::jalr(0, 6, 0));
          p.emit(A::addi(7, 7, 77));  // skipped
          p.label(o);
          p.emit(A::sw(7, 9, 4 * ((planned + 32) % 64)));
          jalr_words.push_back(a);
          jalr_labels.push_back(o);
          continue;
        end
        g.init.write(a, stored, 4);
        load_case(g, p, a, old, d, kind, 4);
      end
    end
    // Sub-word and compressed loads, both halves of a doubleword; base = destination.
    for (int unsigned s = 1; s <= 3; s++) begin
      for (int unsigned h = 0; h < 2; h++) begin
        a = PoisonData + 32'h200 + 16 * s + 4 * h;
        load_case(g, p, a, 32'h7777_0000 + s, 1 + h, 0, s);
      end
    end
    p.li(6, GoodData + 8);
    p.li(5, PoisonData + 32'h300);
    p.emit(A::sw(5, 6, 0));  // good word: the poisoned address
    p.emit(A::lw(6, 6, 0));  // x6 = poisoned address
    p.emit(A::addi(7, 0, 1));
    p.emit(A::addi(7, 7, 1));
    p.emit(A::lw(6, 6, 0));  // poisoned, base = destination: x6 keeps the address
    planned++;
    p.emit(A::sw(6, 9, 0));
    p.emit(A::lw(7, 6, 4));  // poisoned again through the kept base
    planned++;
    p.emit(A::sw(7, 9, 4));
    // Error answers (no raw copy) of even doublewords.
    for (int unsigned d = 1; d <= 2; d++) begin
      load_case(g, p, ErrorData + 32'h10 * d, 32'h6161_0000 + d, d, 0, 4);
      load_case(g, p, ErrorData + 32'h100 + 32'h10 * d, 32'h6262_0000 + d, d, 2, 4);
    end
    // Poisoned ITCM words (data port, both lanes).
    for (int unsigned h = 0; h < 2; h++)
    load_case(g, p, FetchPage0 + 32'h40 + 4 * h, 32'h3C3C, 1, 2, 4);
    p.emit(A::sw(15, 9, 8));
    sp.end_prog(g);
    foreach (jalr_words[i]) g.init.write(jalr_words[i], g.code.addr_of(jalr_labels[i]), 4);
    jalr_words.delete();
    jalr_labels.delete();
    return g;
  endfunction


  // A poisoned code page: addi x7, x7, 1 words (raw copy: auipc x7 after the XOR).
  function void fill_poison_code(idscp_cc_program g, word_t page);
    for (word_t a = page; a < page + 32'h1000; a += 4) g.init.write(a, A::addi(7, 7, 1), 4);
  endfunction

  // Places a routine's code at base (a separate buffer, copied into the image).
  function A routine(word_t base);
    A r = new(base);
    return r;
  endfunction

  function void place(idscp_cc_program g, A r);
    r.finish();
    g.init.load_bytes(r.base, r.bytes);
  endfunction

  // Calls the routine at address t from the main code (x1 = return, also the fetch-fault resume).
  function void call(A p, word_t t);
    string l = uname("R");
    p.li(6, t);
    p.la_to(1, l);
    p.emit(A::jalr(0, 6, 0));
    p.label(l);
    p.emit(A::sw(7, 9, 4 * (uid % 64)));
  endfunction

  word_t drop_entries[6] = '{
      DropPage0 - 32'h20,
      DropPage0 - 32'h10,
      DropPage0 - 32'h8,
      DropPage1 - 32'h20,
      DropPage1 - 32'h10,
      DropPage1 - 32'h8
  };

  function idscp_cc_program fetch_prog();
    idscp_cc_program g = sp.begin_prog("poison_fetch");
    A p = g.code;
    A r;
    word_t pages[6] = '{FetchPage0, FetchPage1, FetchPage2, FetchPage3, DropPage0, DropPage1};
    foreach (pages[i]) begin
      fill_poison_code(g, pages[i]);
      g.init.add_error(pages[i], 32'h1000, 1'b1, 1'b1, 1'b0);
      spike.holes.push_back(pages[i]);
    end
    spike.map_pages.push_back(StoreArea);
    idscp_cc_spike_progs::fill(g, FlipWord - 32'h10, 32, 7);
    g.knobs.raw_flip_lo  = FlipWord;
    g.knobs.raw_flip_hi  = FlipWord + 8;
    g.knobs.raw_flip_bit = 12;
    forbid_lo.push_back(ForbidPage);
    forbid_hi.push_back(ForbidPage + 32'h1000);
    planned = 0;
    // Sequential entry: four instructions, then the page.
    r = routine(FetchPage0 - 16);
    for (int i = 0; i < 4; i++) r.emit(A::addi(7, 7, 3));
    place(g, r);
    // Behind a DIV: the queue holds the poisoned block while it runs.
    r = routine(FetchPage1 - 32);
    r.emit(A::div(4, 2, 3));
    for (int i = 0; i < 7; i++) r.emit(A::addi(7, 7, 3));
    place(g, r);
    // A 32-bit instruction at the page's last halfword: upper half in the page (mtval pc + 2).
    r = routine(FetchPage2 - 16);
    for (int i = 0; i < 3; i++) r.emit(A::addi(7, 7, 3));
    r.emit(A::c_addi(7, 1));
    r.emit(A::addi(7, 7, 5));
    place(g, r);
    // Behind a load with a single-bit raw error and its use.
    r = routine(FetchPage3 - 24);
    r.emit(A::lw(6, 9, FlipWord - idscp_cc_spike_progs::Dtcm - 32'h800));
    r.emit(A::add(7, 6, 6));
    for (int i = 0; i < 4; i++) r.emit(A::addi(7, 7, 3));
    place(g, r);
    // Taken forward branch, JAL and C.J into the pages (each from its own good page).
    r = routine(FetchPage0 - 32'h100);
    r.emit(A::addi(7, 7, 1));
    r.emit(A::beq(0, 0, 32'h110 - 4));
    place(g, r);
    r = routine(FetchPage1 - 32'h100);
    r.emit(A::addi(7, 7, 1));
    r.emit(A::jal(0, 32'h110 - 4));
    place(g, r);
    r = routine(FetchPage2 - 32'h100);
    r.emit(A::addi(7, 7, 1));
    r.emit(A::c_j(32'h112 - 4));
    place(g, r);
    // A taken JALR and a taken JAL in the last block before a poisoned page: the poisoned block
    // fetched behind them is dropped and must not fault; entered 24, 8 and 0 bytes before.
    r = routine(DropPage0 - 32);
    for (int i = 0; i < 6; i++) r.emit(A::addi(7, 7, 3));
    r.emit(A::jalr(0, 1, 0));
    r.emit(A::addi(7, 7, 50));  // skipped
    place(g, r);
    r = routine(DropPage1 - 32'h1000);
    r.emit(A::jalr(0, 1, 0));
    place(g, r);
    r = routine(DropPage1 - 32);
    for (int i = 0; i < 6; i++) r.emit(A::addi(7, 7, 3));
    r.emit(A::jal(0, -int'(32'hFF8)));  // to DropPage1 - 0x1000
    r.emit(A::addi(7, 7, 50));  // skipped
    place(g, r);
    p.li(9, StoreArea);
    p.li(2, 32'h0001_0000);
    p.li(3, 7);
    foreach (drop_entries[i]) call(p, drop_entries[i]);
    call(p, FetchPage0 - 16);
    call(p, FetchPage1 - 32);
    call(p, FetchPage2 - 16);
    call(p, FetchPage3 - 24);
    call(p, FetchPage0 - 32'h100);
    call(p, FetchPage1 - 32'h100);
    call(p, FetchPage2 - 32'h100);
    // JALR straight into the pages: empty queue, offsets 0, 4 and 2 of a block.
    call(p, FetchPage0 + 32'h20);
    call(p, FetchPage1 + 32'h24);
    call(p, FetchPage3 + 32'h2A);
    planned = 10;
    p.emit(A::sw(15, 9, 0));
    sp.end_prog(g);
    return g;
  endfunction

  task run_one(idscp_cc_program g, bit bp);
    bit ok;
    int unsigned exp = planned;
    clear_raw_knobs();
    env.knobs.poison_all = 1;
    env.knobs.poison_xor = PoisonXor;
    env.knobs.error_lo   = ErrorData;
    env.knobs.error_hi   = ErrorData + 32'h1000;
    if (bp) begin
      g.knobs.set_random_traffic();
      g.name = {g.name, "_bp"};
    end
    run_spike(g, ok);
    if (last_ran && ssb.exceptions != exp) begin
      error("faults", $sformatf("%s: %0d exceptions taken, %0d planned", g.name, ssb.exceptions, exp
            ));
    end
    if (last_ran)
      foreach (ssb.records[i]) begin
        idscp_pkg::retire_t r = ssb.records[i].rec;
        if (r.trap && r.cause != idscp_riscv_pkg::EXC_LOAD_ACCESS &&
          r.cause != idscp_riscv_pkg::EXC_INSN_ACCESS) begin
          error("faults", $sformatf("%s: exception cause %0d at pc 0x%08h", g.name, r.cause, r.pc));
        end
      end
    // Reads at the addresses that only the raw copies of the pointers give (kinds 3 and 4): an
    // early read with a raw base would be one (printed; the chapter lets an early read be
    // discarded, so it is not an error by itself).
    if (last_ran) begin
      int unsigned n = 0;
      foreach (env.dtcm.grants[i]) begin
        if (!env.dtcm.grants[i].write && env.dtcm.grants[i].addr >= RawPtrLo &&
            env.dtcm.grants[i].addr < RawPtrHi)
          n++;
      end
      idscp_dv_pkg::idscp_report::info(
          name, $sformatf("%s: %0d data reads at raw-derived pointer addresses", g.name, n));
    end
    clear_raw_knobs();
  endtask

  virtual task run();
    start_monitors();
    for (int bp = 0; bp < 2; bp++) begin
      idscp_cc_program g;
      spike.clear_pages();
      g = loads_prog();
      run_one(g, bp[0]);
      spike.clear_pages();
      g = fetch_prog();
      run_one(g, bp[0]);
    end
  endtask

endclass
