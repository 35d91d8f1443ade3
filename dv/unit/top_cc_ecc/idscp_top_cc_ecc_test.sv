// idscp_top_cc_ecc_test: single- and double-bit TCM errors under the control core (server-main;
// firmware cc_ecc on the control core alone, constants of cc_ecc_test.h). The firmware arms the
// EMU's ITCM and DTCM bank 0 injections, stores the affected word, then fetches it (an ITCM code
// snippet) or loads it (DTCM), with the instruction that uses the value right behind it, behind
// one and behind two other instructions, and checks the results, the traps and the EMU records
// (see cc_ecc.c). The base test checks the verdict and compares every retire record with the
// reference model, which applies the design's load access faults; this class applies the
// design's instruction access faults to the model the same way (a one-shot fetch error over the
// whole space for that record), and fails on any control-core record that writes a register or
// stores a value made from an uncorrected word: the flipped load value, the immediate of the
// flipped ITCM word, or twice either (the dependent add). The single-bit values are checked by
// the model comparison.
class idscp_top_cc_ecc_test extends idscp_top_sys_test;

  // cc_ecc_test.h
  localparam word_t LoadValue = 32'h1C3B_5A79;
  localparam int unsigned DtcmBit2A = 4;
  localparam int unsigned DtcmBit2B = 17;
  localparam word_t Imm = 32'h0000_02A5;
  localparam int unsigned ItcmImmBit2A = 21 - 20;
  localparam int unsigned ItcmImmBit2B = 26 - 20;
  localparam int unsigned AuxCase = 0;
  localparam int unsigned AuxGot = 1;
  localparam int unsigned AuxCeDelta = 2;
  localparam int unsigned AuxStatus = 3;
  localparam int unsigned AuxAddr = 4;
  localparam int unsigned NumCases = 12;
  localparam word_t WholeSpace = 32'hFFFF_FFFF;

  word_t bad_values[$];
  int unsigned bad_seen = 0;
  int unsigned fetch_faults = 0;

  localparam word_t BadLoad = LoadValue ^ (word_t'(1) << DtcmBit2A) ^ (word_t'(1) << DtcmBit2B);
  localparam word_t BadImm = Imm ^ (word_t'(1) << ItcmImmBit2A) ^ (word_t'(1) << ItcmImmBit2B);

  function new(string name, idscp_top_env env);
    super.new(name, env);
    bad_values = '{BadLoad, 2 * BadLoad, BadImm, 2 * BadImm};
  endfunction

  virtual function void configure();
    cc_prog = "cc_ecc";
    // No compute hart runs: the firmware's image stands in for the compute image.
    cmp_prog = "cc_ecc";
    hart_mask = 0;
    max_cycles = 400000;
  endfunction

  function void check_values(idscp_pkg::retire_t d);
    if (d.trap) return;
    foreach (bad_values[k]) begin
      if ((d.rd_we && d.rd != 0 && d.rd_wdata == bad_values[k]) ||
          (d.mem_valid && d.mem_write && d.mem_wdata == bad_values[k])) begin
        bad_seen++;
        idscp_report::error(
            name, $sformatf(
            "control core pc 0x%08h retired the uncorrected value 0x%08h", d.pc, bad_values[k]));
      end
    end
  endfunction

  protected task consume_ecc();
    idscp_top_retire_item it;
    forever begin
      bit fetch_fault;
      env.mon.out_mbx.get(it);
      fetch_fault = it.r.hart == 0 && it.r.trap && !it.r.cause[31] &&
          it.r.cause == word_t'(idscp_riscv_pkg::EXC_INSN_ACCESS);
      if (it.r.hart == 0) check_values(it.r);
      if (fetch_fault) begin
        env.mem.add_error('0, WholeSpace, 1'b1, 1'b0, 1'b0);
        fetch_faults++;
      end
      sys_sb.check(it);
      if (fetch_fault) void'(env.mem.err_ranges.pop_back());
    end
  endtask

  // As idscp_top_sys_test::run(), with the records going through consume_ecc().
  virtual task run();
    configure();
    load_files();
    fork
      env.axi_mem.run();
      env.host.run();
      env.apb.run();
      env.irq.run();
      env.mon.run();
      env.axi_sb.run();
      consume_ecc();
    join_none
    body();
    print_stats();
    env.final_check();
  endtask

  virtual task body();
    bit all_in;
    word_t v[5];
    reset_and_boot();
    wait_verdicts(all_in);
    check_results();
    for (int k = 0; k < 5; k++) read_word(AuxBase + 4 * k, v[k]);
    if (v[AuxCase] != 0) begin
      idscp_report::info(name, $sformatf(
                         {
                           "case %0d of %0d: value 0x%08h, B_CE_COUNT delta %0d,",
                           " B_STATUS 0x%08h, B_ADDR 0x%08h"
                         },
                         v[AuxCase],
                         NumCases,
                         v[AuxGot],
                         v[AuxCeDelta],
                         v[AuxStatus],
                         v[AuxAddr]
                         ));
    end
    void'(idscp_report::check(
        env.sb.traps[0] == 6,
        name,
        $sformatf(
            "%0d control-core traps, 6 planned (3 load and 3 instruction access faults)",
            env.sb.traps[0])
    ));
    void'(idscp_report::check(
        fetch_faults == 3, name, $sformatf("%0d instruction access faults, 3 planned", fetch_faults)
    ));
    idscp_report::info(name, $sformatf(
                       "%0d cases, %0d control-core traps, %0d records with uncorrected values",
                       NumCases,
                       env.sb.traps[0],
                       bad_seen
                       ));
  endtask

endclass
