// idscp_top_emu_seq_test: loss-free clear of an error record at the top level (server-main;
// firmware emu_seq_cc on the control core alone, constants of emu_seq_test.h). The firmware
// reads the DTCM bank's corrected record with the driver and signals it (phase marker); this
// class then reads a DTCM word that the firmware stored with two check bits flipped, through the
// AXI subordinate, so that an uncorrected event lands in the record between the firmware's read
// and its clear, and lets the firmware go on once the record has changed. The firmware checks,
// with the expected values of doc/units/emu.rst (Record sequence number, Clear, Stale-clear
// counter): the driver's clear of the record it read (idscp_emu_clear_rec) is stale (record
// still valid, uncorrected, overflow set, a new number, the address of the uncorrectable word;
// EMU_STALE_CLEARS one more); the driver's read-and-clear (idscp_emu_take) empties the record and
// counts nothing. This class checks the
// firmware's verdict and phase, the subordinate's answer to the poisoned read (SLVERR), and
// prints the values the firmware reported; the retire stream is compared with the reference
// model (idscp_top_sys_sb).
class idscp_top_emu_seq_test extends idscp_top_sys_test;

  // emu_seq_test.h
  localparam word_t WordUe = 32'h0010_4904;
  localparam word_t PhaseRead = 32'h82;
  localparam word_t PhaseEnd = 32'h8F;
  localparam int unsigned AuxGo = 0;
  localparam int unsigned AuxSeq0 = 1;
  localparam int unsigned AuxSeq1 = 2;
  localparam int unsigned AuxStale = 3;
  localparam int unsigned AuxEnd = 6;
  localparam word_t GoMagic = 32'h60A1_1E57;
  localparam int unsigned PollGap = 50;
  localparam int unsigned MaxPolls = 4000;
  // Cycles from the poisoned read's response until the firmware may clear: the TCM event is in
  // the record 2 cycles after the event (doc/units/emu.rst, Latency); generous margin.
  localparam int unsigned SettleCycles = 40;
  localparam int unsigned SeqLo = 16;
  localparam int unsigned SeqW = 8;

  word_t phase;

  function new(string name, idscp_top_env env);
    super.new(name, env);
  endfunction

  virtual function void configure();
    cc_prog = "emu_seq_cc";
    // No compute hart runs: the firmware's image stands in for the compute image.
    cmp_prog = "emu_seq_cc";
    hart_mask = 0;
    max_cycles = 400000;
  endfunction

  // A mailbox word written by the testbench through the AXI subordinate: the model memory and
  // the scoreboard's history of the word take the value first, so that the control core's loads
  // of the word match before and after the write lands.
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
            "subordinate write of the mailbox word 0x%08h answered %0d", wa, resp)
    ));
  endtask

  task provoke_event();
    word_t v;
    idscp_axi_pkg::axi_resp_e resp;
    phase = '0;
    for (int unsigned n = 0; n < MaxPolls && phase != PhaseRead; n++) begin
      env.wait_cycles(PollGap);
      read_word(MarkBase, phase);
      if (env.sb.cc_status_seen) break;
    end
    if (phase != PhaseRead) begin
      idscp_report::error(name, $sformatf("firmware never reached its read (phase 0x%0h)", phase));
      return;
    end
    env.host.read32(WordUe, v, resp);
    void'(idscp_report::check(
        resp == idscp_axi_pkg::AXI_RESP_SLVERR,
        name,
        $sformatf(
            "subordinate read of the uncorrectable word 0x%08h answered %0d, expected SLVERR",
            WordUe,
            resp)
    ));
    env.wait_cycles(SettleCycles);
    host_mbox_write(AuxBase + 4 * AuxGo, GoMagic);
  endtask

  task report_values();
    word_t s0;
    word_t s1;
    word_t s2;
    word_t st [3];
    read_word(AuxBase + 4 * AuxSeq0, s0);
    read_word(AuxBase + 4 * AuxSeq1, s1);
    read_word(AuxBase + 4 * AuxEnd, s2);
    for (int k = 0; k < 3; k++) read_word(AuxBase + 4 * (AuxStale + k), st[k]);
    idscp_report::info(name, $sformatf(
                       {
                         "B_STATUS read 0x%08h (number %0d), after the stale clear 0x%08h (%0d),",
                         " after the matching clear 0x%08h (%0d)"
                       },
                       s0,
                       s0[SeqLo+:SeqW],
                       s1,
                       s1[SeqLo+:SeqW],
                       s2,
                       s2[SeqLo+:SeqW]
                       ));
    idscp_report::info(name, $sformatf(
                       "EMU_STALE_CLEARS %0d before, %0d after the stale clear, %0d at the end",
                       st[0],
                       st[1],
                       st[2]
                       ));
  endtask

  virtual task body();
    bit all_in;
    reset_and_boot();
    fork
      provoke_event();
    join_none
    wait_verdicts(all_in);
    check_results();
    read_word(MarkBase, phase);
    void'(idscp_report::check(
        phase == PhaseEnd, name, $sformatf("firmware stopped in phase 0x%0h", phase)
    ));
    report_values();
  endtask

endclass
