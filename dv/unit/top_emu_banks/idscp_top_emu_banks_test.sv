// idscp_top_emu_banks_test: the corrected-event counters and threshold interrupts of every
// record bank of the error management unit at the top level, with corrected events of several
// sources arriving in the same cycle (server-main: 8 banks; bring-up: 2 banks; firmware
// emu_banks_cc, compute program emu_banks_cmp on harts 1 and 2, their _2 builds for bring-up;
// constants of emu_banks_test.h; phases in emu_banks_cc.c). Every bank first reaches its
// threshold through a count write; then words with a persistent single-bit error are read at
// once by the control core (ITCM), compute hart 1 (DTCM bank 0), compute hart 2 (a D-cache line
// filled with the data injection armed) and this class (FIXED bursts of the AXI subordinate on a
// DTCM bank 1 word), so that corrected events of the ITCM, DTCM (two ports) and D-cache sources
// meet in one cycle: server-main banks 0, 1 and 3 (bank 1 from two ports), bring-up all into bank
// 0. The busiest bank counts from 0xFFF0 with threshold 0xFFFF (saturation). The probes
// (idscp_top_emu_banks_probes.svh) step the reference model of the EMU with the events and
// register requests the EMU receives and compare every bank's count, flag, record, threshold and
// control, irq_o and every EMU register response with it in every cycle (check emu_model). This
// class also checks (with the chapter's rules as the counts): the image leaves the ITCM test row
// free; its bursts read the corrected value; at least MinMulti cycles with two or more corrected
// events in one bank, and (server-main) MinMulti cycles with corrected events in two or more
// banks (check emu_same_cycle); a threshold-flag rise with the interrupt enabled in every bank,
// two or more in every bank with a source (check emu_thr_every_bank); the firmware's verdict and
// its interrupt count per bank, equal to the flag rises the model saw (check emu_irq_count); the
// retire streams against the reference model.
class idscp_top_emu_banks_test extends idscp_top_sys_test;

  // emu_banks_test.h
  localparam word_t PhaseTraffic = 32'h82;
  localparam word_t PhaseEnd = 32'h8F;
  localparam int unsigned AuxBench = 3;
  localparam int unsigned AuxIrq = 4;
  localparam word_t BenchMagic = 32'h0000_B0B5;
  localparam word_t ItcmWord = 32'h0000_0F00;
  localparam word_t FetchMargin = 32'h40;
  localparam word_t RowBytes = 32'h8;
  localparam word_t D1Value = 32'h5AC3_0296;
  localparam int unsigned Bursts = 40;
  localparam int unsigned BurstBeats = 16;
  localparam int unsigned PollGap = 50;
  localparam int unsigned MaxPolls = 20000;
  localparam int unsigned MinMulti = 10;

  word_t d1_word;
  int unsigned burst_beats_ok = 0;

  function new(string name, idscp_top_env env);
    super.new(name, env);
  endfunction

  virtual function void configure();
    bit bu = (env.cfg.emu_banks == 2);
    if (env.cfg.emu_banks != 2 && env.cfg.emu_banks != 8)
      idscp_report::fatal(name, $sformatf("no programs for %0d banks", env.cfg.emu_banks));
    cc_prog = bu ? "emu_banks_cc_2" : "emu_banks_cc";
    cmp_prog = bu ? "emu_banks_cmp_2" : "emu_banks_cmp";
    cmp_entry = CmpEntryExt;
    hart_mask = 32'h6;
    d1_word = bu ? 32'h0010_0C00 : 32'h0011_0100;
    max_cycles = 600000;
  endfunction

  // A mailbox word written through the AXI subordinate: the model memory and the scoreboard's
  // history of the word take the value first, so that the control core's loads of the word
  // match before and after the write lands.
  task host_mbox_write(word_t addr, word_t v);
    word_t wa;
    word_t q[$];
    idscp_axi_pkg::axi_resp_e resp;
    wa = {addr[31:2], 2'b00};
    for (int i = 0; i < 4; i++) env.mem.write8(wa + i, v[8*i+:8]);
    if (env.sb.mbox_hist.exists(wa)) q = env.sb.mbox_hist[wa];
    q.push_back(v);
    env.sb.mbox_hist[wa] = q;
    env.host.write32(wa, v, resp);
    void'(idscp_report::check(
        resp == idscp_axi_pkg::AXI_RESP_OKAY,
        name,
        $sformatf(
            "check emu_bench_write: subordinate write of 0x%08h answered %0d", wa, resp)
    ));
  endtask

  // The testbench's source: FIXED bursts reading the DTCM bank 1 word once the firmware is in
  // its traffic phase; then the done word.
  task bench_bursts();
    word_t phase = '0;
    for (int unsigned n = 0; n < MaxPolls && phase != PhaseTraffic; n++) begin
      env.wait_cycles(PollGap);
      read_word(MarkBase, phase);
      if (env.sb.cc_status_seen) return;
    end
    if (phase != PhaseTraffic) return;
    for (int unsigned k = 0; k < Bursts; k++) begin
      logic [31:0] d[$];
      idscp_axi_pkg::axi_resp_e r[$];
      env.host.read_burst(d1_word, BurstBeats, idscp_axi_pkg::AXI_BURST_FIXED, 3'd2, d, r);
      foreach (d[i]) begin
        if (d[i] === D1Value && r[i] == idscp_axi_pkg::AXI_RESP_OKAY) burst_beats_ok++;
      end
      env.wait_cycles($urandom % 20);
    end
    host_mbox_write(AuxBase + 4 * AuxBench, BenchMagic);
  endtask

  function void check_image();
    int unsigned n = 0;
    foreach (cc_img.bytes[a]) begin
      if (a >= ItcmWord - FetchMargin && a < ItcmWord + RowBytes) n++;
    end
    void'(idscp_report::check(
        n == 0,
        name,
        $sformatf(
            "check emu_image: the firmware image holds %0d bytes at or below the row 0x%08h",
            n,
            ItcmWord)
    ));
  endfunction

  virtual task body();
    bit all_in;
    word_t v;
    int unsigned banks = env.cfg.emu_banks;
    check_image();
    reset_and_boot();
    fork
      bench_bursts();
    join_none
    wait_verdicts(all_in);
    check_results();
    read_word(MarkBase, v);
    void'(idscp_report::check(
        v == PhaseEnd, name, $sformatf("check emu_phase: firmware stopped in phase 0x%0h", v)
    ));
    void'(idscp_report::check(
        burst_beats_ok == Bursts * BurstBeats,
        name,
        $sformatf(
            "check emu_burst_data: %0d of %0d burst beats read 0x%08h with OKAY",
            burst_beats_ok,
            Bursts * BurstBeats,
            D1Value)
    ));
    $display("EMU banks: %0d cycles compared, %0d register responses, %0d mismatches", eb_cycle,
             eb_reads_checked, eb_mismatches);
    $display("EMU banks: %0d cycles with two or more corrected events in one bank (at most %0d),",
             eb_multi_bank_cycles, eb_max_per_bank);
    $display("EMU banks: %0d cycles with corrected events in two or more banks, %0d saturating %s",
             eb_several_banks_cycles, eb_saturations, "count steps");
    foreach (eb_src_events[s])
      if (eb_src_events[s] != 0)
        $display("EMU banks: source %0d: %0d corrected events", s, eb_src_events[s]);
    void'(idscp_report::check(
        eb_mismatches == 0 && eb_compared != 0,
        name,
        $sformatf(
            "check emu_model: %0d mismatches against the reference model", eb_mismatches)
    ));
    void'(idscp_report::check(
        eb_multi_bank_cycles >= MinMulti && (banks == 2 || eb_several_banks_cycles >= MinMulti),
        name,
        $sformatf(
            "check emu_same_cycle: %0d cycles with several events in one bank, %0d in several %s",
            eb_multi_bank_cycles,
            eb_several_banks_cycles,
            "banks")
    ));
    for (int unsigned b = 0; b < banks; b++) begin
      bit active = (banks == 2) ? (b == 0) : (b inside {0, 1, 3});
      $display("EMU banks: bank %0d: %0d corrected events, %0d threshold-flag rises", b,
               eb_bank_events[b], eb_flag_rises[b]);
      void'(idscp_report::check(
          eb_flag_rises[b] >= (active ? 3 : 1),
          name,
          $sformatf(
              "check emu_thr_every_bank: bank %0d: %0d threshold-flag rises, expected at least %0d",
              b,
              eb_flag_rises[b],
              active ? 3 : 1)
      ));
      read_word(AuxBase + 4 * (AuxIrq + b), v);
      void'(idscp_report::check(
          v == eb_flag_rises[b],
          name,
          $sformatf(
              "check emu_irq_count: bank %0d: the handler counted %0d interrupts, %0d flag rises",
              b,
              v,
              eb_flag_rises[b])
      ));
    end
  endtask

endclass
