// idscp_top_lrsc_test: traps and writes between an LR.W and its SC.W on every compute hart at
// once (server-main: harts 1..4, bring-up: harts 1 and 2), each hart on its own reservation
// granules in the DTCM (programs lrsc_cmp.c and the firmware lrsc_cc.c). Atomics are supported on
// the DTCM only (architecture chapter; elsewhere they take a store/AMO access fault), so no case
// uses external memory. The expected SC results follow the specification: a trap of the hart
// (exception or interrupt) clears its reservation (compute pipeline chapter), a write to the
// granule by any hart or port and an SC of the hart clear it, a read or a write to another word
// does not (TCM chapter); the SC answers 0 on success and 1 on failure (D-cache chapter).
// * Run 1 (lrsc_trap_<n>): the control case (nothing between LR and SC: success, the granule
//   written), ECALL, a 32-bit and a 16-bit illegal encoding, EBREAK, a misaligned load, store and
//   LR, a load access fault (failure, the granule unchanged), a store to the neighbouring word and
//   a load of the granule (success), an SC to another word and the SC after it (both fail).
// * Run 2 (lrsc_mt_<n>, twice with different AXI timing): the control case on all harts at once;
//   a word and a byte store of the hart to its granule; its own software interrupt and its timer
//   interrupt between LR and SC; a store of the preceding hart to the granule (every hart at
//   once); traps of half the harts (ECALL, then the software interrupt on the other half) while
//   every hart holds a reservation: only the harts that trapped fail their SC; a word store, a
//   byte store and a software interrupt by the control core.
// Checks: every record of every hart against the reference model (which clears a hart's
// reservation on its traps and on any core's write to the word; idscp_top_lrsc_sb checks the
// latter independently); run 1 also against Spike, which drops the reservation on every trap as
// the specification does. Spike keeps a reservation across a store of the same hart to the
// granule, takes no interrupt and runs the harts in quanta, so the cases of run 2 are compared
// with the model only (as the tests of the system units do). Each hart checks its SC results
// and granule values itself (verdict, RESULT word); the bench reads every result slot and the
// trap counters through the AXI subordinate and compares them with the values computed here from
// the rules above; the hart blocks are compared with the model memory. The cycle watchdog of the
// base test ends a hung run.
class idscp_top_lrsc_test extends idscp_top_rand_test;

  // Hart blocks of lrsc_cmp.c: block of hart h at BlockBase + BlockBytes * (h - 1); granule of
  // case c at + 8c; result slots at + ResOffset + 8c (SC result, granule value); counters.
  localparam word_t BlockBase = 32'h0010_0000;
  localparam word_t BlockBytes = 32'h100;
  localparam word_t GranStride = 8;
  localparam word_t ResOffset = 32'h80;
  localparam word_t ExcCountOffset = 32'hF0;
  localparam word_t IrqCountOffset = 32'hF8;
  localparam int unsigned BlockHarts = 4;  // blocks read back (1 KB, both configurations)
  // Values of lrsc_cmp.c.
  localparam word_t InitBase = 32'h5A00_0011;
  localparam word_t DataBase = 32'hA500_0022;
  localparam word_t OwnBase = 32'h3C00_0033;
  localparam word_t OtherBase = 32'hC300_0055;
  localparam word_t NeighbourBase = 32'h6600_0077;
  localparam word_t OwnByte = 32'h44;
  localparam word_t CcByte = 32'hCC;
  // Parts of lrsc_cmp.c and their cases.
  localparam int unsigned PartTrap = 1;
  localparam int unsigned PartShared = 2;
  localparam int unsigned TrapCases = 13;
  localparam int unsigned SharedCases = 11;
  localparam word_t ScOk = 32'h0;
  localparam word_t ScFail = 32'h1;

  idscp_top_lrsc_sb lrsc_sb;
  int unsigned run_part[$];
  int unsigned sc_checked = 0;
  int unsigned sc_ok_seen = 0;
  int unsigned sc_fail_seen = 0;

  function new(string name, idscp_top_env env);
    super.new(name, env);
    lrsc_sb = new("retire_sb", env.mem, env.cov);
    env.sb = lrsc_sb;
    env.axi_sb.retire_sb = lrsc_sb;
  endfunction

  virtual function void configure();
    int unsigned n = env.cfg.num_cmp_harts;
    int unsigned mask = ((1 << n) - 1) << 1;
    string sfx = $sformatf("_%0d", n);
    if (n != 2 && n != 4) idscp_report::fatal(name, $sformatf("no programs for %0d harts", n));
    add_run({"lrsc_cc", sfx}, {"lrsc_trap", sfx}, CmpEntryExt, mask, 0);
    run_part.push_back(PartTrap);
    add_run({"lrsc_cc", sfx}, {"lrsc_mt", sfx}, CmpEntryExt, mask, 1);
    run_part.push_back(PartShared);
    add_run({"lrsc_cc", sfx}, {"lrsc_mt", sfx}, CmpEntryExt, mask, 2);
    run_part.push_back(PartShared);
    foreach (runs[i]) begin
      runs[i].use_spike = (run_part[i] == PartTrap);
      add_check(i, BlockBase, BlockBytes * BlockHarts);
    end
    run_cycles = 400000;
  endfunction

  // ------------------------------------------------------------------------------ expectations
  static function word_t block(int unsigned h);
    return BlockBase + BlockBytes * (h - 1);
  endfunction

  static function word_t gran(int unsigned h, int unsigned c);
    return block(h) + GranStride * c;
  endfunction

  static function word_t val(word_t base, int unsigned a, int unsigned b);
    return base | (word_t'(a) << 16) | (word_t'(b) << 8);
  endfunction

  // Index of hart h among the started harts, and the started hart before it (cyclic).
  function int unsigned hart_index(int unsigned h);
    int unsigned i = 0;
    for (int unsigned k = 1; k < h; k++) i += hart_mask[k];
    return i;
  endfunction

  function int unsigned prev_hart(int unsigned h);
    for (int k = int'(h) - 1; k >= 1; k--) if (hart_mask[k]) return k;
    for (int k = MaxHarts - 1; k > int'(h); k--) if (hart_mask[k]) return k;
    return h;
  endfunction

  // Expected SC success and granule value of case c of hart h.
  function void expect_case(int unsigned part, int unsigned h, int unsigned c, output bit ok,
                            output word_t v);
    word_t init = val(InitBase, h, c);
    word_t data = val(DataBase, h, c);
    bit odd = hart_index(h) % 2;
    ok = 1'b0;
    v  = init;
    if (part == PartTrap) begin
      case (c)
        0, 9, 10: ok = 1'b1;  // nothing, a store to the neighbour, a load of the granule
        11: v = val(NeighbourBase, h, c);  // SC to the neighbouring word: nothing written
        default: ;  // a trap of the hart; 12: the SC after a failed SC
      endcase
    end else begin
      case (c)
        0: ok = 1'b1;
        1: v = val(OwnBase, h, c);
        2: v = (init & ~32'hFF00) | (OwnByte << 8);
        5: v = val(OtherBase, prev_hart(h), h);
        6: ok = odd;  // the harts of even index took an ECALL
        7: ok = !odd;  // the harts of odd index took their software interrupt
        8: v = ~gran(h, c);
        9: v = (init & ~32'hFF_0000) | (CcByte << 16);
        default: ;  // 3, 4, 10: interrupts of the hart
      endcase
    end
    if (ok) v = data;
  endfunction

  task check_word(word_t addr, word_t want, string what);
    word_t v;
    read_word(addr, v);
    void'(idscp_report::check(
        v == want, name, $sformatf("%s: 0x%08h, expected 0x%08h", what, v, want)
    ));
  endtask

  task read_word(word_t addr, output word_t v);
    idscp_axi_pkg::axi_resp_e resp;
    env.host.read32(addr, v, resp);
    void'(idscp_report::check(
        resp == idscp_axi_pkg::AXI_RESP_OKAY,
        name,
        $sformatf(
            "subordinate read of 0x%08h answered %0d", addr, resp)
    ));
  endtask

  // Result slots and trap counters of every started hart against the expectations.
  task check_cases(int unsigned i);
    int unsigned part = run_part[i];
    int unsigned cases = (part == PartTrap) ? TrapCases : SharedCases;
    int unsigned checked = 0;
    for (int unsigned h = 1; h < MaxHarts; h++) begin
      bit odd = hart_index(h) % 2;
      if (!hart_mask[h]) continue;
      for (int unsigned c = 0; c < cases; c++) begin
        bit ok;
        word_t v;
        word_t rd;
        expect_case(part, h, c, ok, v);
        read_word(block(h) + ResOffset + GranStride * c, rd);
        void'(idscp_report::check(
            rd == (ok ? ScOk : ScFail),
            name,
            $sformatf(
                "run %0d hart %0d case %0d: SC result %0d, expected %0d (%s)",
                i,
                h,
                c,
                rd,
                ok ? ScOk : ScFail,
                ok ? "success" : "failure")
        ));
        check_word(block(h) + ResOffset + GranStride * c + 4, v, $sformatf(
                   "run %0d hart %0d case %0d: granule after the SC", i, h, c));
        if (rd == ScOk) sc_ok_seen++;
        else sc_fail_seen++;
        checked++;
      end
      check_word(block(h) + ExcCountOffset, (part == PartTrap) ? 8 : (odd ? 0 : 1), $sformatf(
                 "run %0d hart %0d: exceptions", i, h));
      check_word(block(h) + IrqCountOffset, (part == PartTrap) ? 0 : (odd ? 4 : 3), $sformatf(
                 "run %0d hart %0d: interrupts", i, h));
    end
    sc_checked += checked;
    idscp_report::info(name, $sformatf("run %0d: %0d SC results checked", i, checked));
  endtask

  // A run compared with Spike must have reached every hart's exit store in Spike's log.
  function void check_spike(int unsigned i);
    for (int unsigned h = 1; h < MaxHarts; h++) begin
      if (!hart_mask[h]) continue;
      void'(idscp_report::check(
          lrsc_sb.spike_done[h] && lrsc_sb.spike_checked[h] != 0 && !lrsc_sb.spike_ended[h],
          name,
          $sformatf(
              "run %0d hart %0d: Spike comparison not completed (%0d records, done %0d, ended %0d)",
              i,
              h,
              lrsc_sb.spike_checked[h],
              lrsc_sb.spike_done[h],
              lrsc_sb.spike_ended[h])
      ));
      idscp_report::info(
          name, $sformatf(
          "run %0d hart %0d: %0d records compared with Spike", i, h, lrsc_sb.spike_checked[h]));
    end
  endfunction

  virtual task run_finished(int unsigned i);
    check_cases(i);
    if (runs[i].use_spike) check_spike(i);
  endtask

  // ------------------------------------------------------------------------------ run
  protected task consume();
    idscp_top_retire_item it;
    forever begin
      env.mon.out_mbx.get(it);
      lrsc_sb.check(it);
    end
  endtask

  // As idscp_top_rand_test::run(), with the retire records going to idscp_top_lrsc_sb::check().
  virtual task run();
    configure();
    fork
      env.axi_mem.run();
      env.host.run();
      env.apb.run();
      env.irq.run();
      env.mon.run();
      env.axi_sb.run();
      consume();
    join_none
    body();
    print_stats();
    env.final_check();
    $display("SC results checked %0d (%0d successes, %0d failures)", sc_checked, sc_ok_seen,
             sc_fail_seen);
  endtask

endclass
