// idscp_top_seg_fw_test: segment-table and firewall-window changes under traffic (server-main:
// harts 1..4, bring-up: harts 1 and 2; firmware seg_fw_cc_<n>, compute program seg_fw_cmp_<n>,
// constants and the schedule of seg_fw_test.h). While every compute hart loads from segment 10,
// stores to segment 11 and to its firewall words in the DTCM, the control core changes segment
// 10's attributes (cacheable, device, non-cacheable, closed), segment 11's compute access enable
// and the private window (over the firewall words or at its reset value): SF_STEPS steps, each
// written, read back and published through the epoch word, then SF_RACES quick changes. Checks:
// * the harts' own checks of every iteration made inside one step (seg_fw_cmp.c: a load faults
//   iff segment 10 is closed and otherwise reads its pattern; a store faults iff segment 11 is
//   closed or the window covers the word) and the number of such iterations per step (check
//   segfw_stable, segfw_steps_seen);
// * every accepted AXI request and every compute write granted by the DTCM against the copy of
//   the table and the window in the probes (idscp_top_seg_fw_probes.svh: denial, order, AxCACHE,
//   blocking, error response, firewall events), the firewall words' final contents (check
//   segfw_fw_content), every denial's error event seen and every accepted request sent (check
//   segfw_open_at_end), all three AxCACHE kinds of segment 10 seen, at least one denial at the AXI
//   manager and one write blocked by the TCM (check segfw_races);
// * every compute access fault explained by the history (idscp_top_seg_fw_sb), every
//   load-store-unit firewall event with its fault, and every record against the reference model
//   (faults adopted), the AXI checks of idscp_top_axi_sb.
class idscp_top_seg_fw_test extends idscp_top_sys_test;

  // seg_fw_test.h
  localparam int unsigned Steps = 8;
  localparam word_t Seg10 = 32'hA000_0000;
  localparam word_t Seg11 = 32'hB000_0000;
  localparam word_t PatXor = 32'h5EC0_A5A5;
  localparam word_t StXor = 32'h11C0_FFEE;
  localparam word_t LogBase = 32'h0010_0000;
  localparam int unsigned LogStable = 1;
  localparam int unsigned LogBad = 2;
  localparam int unsigned LogFirst = 6;
  localparam int unsigned LogSteps = 8;
  localparam int unsigned LogOther = 5;

  idscp_top_seg_fw_sb sf_sb;
  idscp_top_seg_fw_axi_sb sf_axi_sb;
  word_t f_base;

  function new(string name, idscp_top_env env);
    super.new(name, env);
    sf_sb = new("retire_sb", env.mem, env.cov);
    sys_sb = sf_sb;
    env.sb = sf_sb;
    sf_axi_sb = new("axi_sb", env.axi_mem, env.mem, sf_sb, env.cfg.num_cmp_harts);
    env.axi_sb = sf_axi_sb;
  endfunction

  virtual function void configure();
    int unsigned n = env.cfg.num_cmp_harts;
    if (n != 2 && n != 4) idscp_report::fatal(name, $sformatf("no programs for %0d harts", n));
    cc_prog = $sformatf("seg_fw_cc_%0d", n);
    cmp_prog = $sformatf("seg_fw_cmp_%0d", n);
    cmp_entry = CmpEntryExt;
    hart_mask = ((1 << n) - 1) << 1;
    f_base = (n == 4) ? 32'h0011_B000 : 32'h0010_0D00;
    max_cycles = 800000;
    // Long write acknowledges: the harts' racing stores stay in the store buffer for a while
    // (device stores of one hart are sent one at a time, DTCM stores wait behind older entries,
    // an uncached load waits for the hart's stores), so changes land between their decode and
    // their acceptance at the AXI manager or their grant at the TCM.
    env.axi_mem.wr_lat_min = 20;
    env.axi_mem.wr_lat_max = 60;
    env.axi_mem.rd_lat_min = 5;
    env.axi_mem.rd_lat_max = 30;
  endfunction

  // Segment 10's pattern and segment 11's store values in the AXI memory and the model.
  virtual task before_release();
    for (int unsigned h = 1; h < MaxHarts; h++) begin
      if (!hart_mask[h]) continue;
      for (word_t off = 0; off < 32'h100; off += 4) begin
        word_t a10 = Seg10 + 32'h100 * h + off;
        word_t a11 = Seg11 + 32'h100 * h + off;
        word_t v10 = a10 ^ PatXor;
        word_t v11 = a11 ^ StXor;
        for (int b = 0; b < 4; b++) begin
          env.axi_mem.write_byte({8'h00, a10 + b}, v10[8*b+:8]);
          env.mem.write8(a10 + b, v10[8*b+:8]);
          env.axi_mem.write_byte({8'h00, a11 + b}, v11[8*b+:8]);
          env.mem.write8(a11 + b, v11[8*b+:8]);
        end
      end
    end
  endtask

  task check_harts();
    for (int unsigned h = 1; h < MaxHarts; h++) begin
      word_t v;
      word_t lb = LogBase + 32'h100 * (h - 1);
      if (!hart_mask[h]) continue;
      read_word(lb + 4 * LogBad, v);
      if (v != 0) begin
        word_t first;
        read_word(lb + 4 * LogFirst, first);
        idscp_report::error(name, $sformatf(
                            "check segfw_stable: hart %0d: %0d iterations inside a step %s %s",
                            h,
                            v,
                            "did not follow it; first in step",
                            $sformatf(
                                "%0d, accesses 0x%0h (4 load, 2 store of segment 11, 1 firewall)",
                                first >> 8,
                                first & 32'hFF
                            )
                            ));
      end
      read_word(lb + 4 * LogOther, v);
      void'(idscp_report::check(
          v == 0, name, $sformatf("check segfw_stable: hart %0d took %0d other traps", h, v)
      ));
      for (int unsigned k = 0; k < Steps; k++) begin
        read_word(lb + 4 * (LogSteps + k), v);
        void'(idscp_report::check(
            v != 0,
            name,
            $sformatf(
                "check segfw_steps_seen: hart %0d made no iteration inside step %0d", h, k)
        ));
      end
      read_word(lb + 4 * LogStable, v);
      idscp_report::info(name, $sformatf("hart %0d: %0d iterations inside a step", h, v));
    end
  endtask

  task check_fw_words();
    int unsigned bad = 0;
    int unsigned n = 0;
    for (int unsigned h = 1; h < MaxHarts; h++) begin
      if (!hart_mask[h]) continue;
      for (int unsigned i = 0; i < 16; i++) begin
        word_t a = f_base + 32'h40 * (h - 1) + 4 * i;
        word_t v;
        word_t want = sf_fmem.exists(a) ? sf_fmem[a] : '0;
        read_word(a, v);
        n++;
        if (v != want && bad++ < 5)
          idscp_report::error(name, $sformatf(
                              "check segfw_fw_content: firewall word 0x%08h: 0x%08h, %s 0x%08h",
                              a,
                              v,
                              "the writes the window let through give",
                              want
                              ));
      end
    end
    idscp_report::info(name, $sformatf("%0d firewall words read back, %0d differ", n, bad));
  endtask

  // Every firewall fault with the load-store unit's firewall event of its hart and address.
  function void match_fw_events();
    int unsigned missing = 0;
    foreach (sf_fault_fw_hart[i]) begin
      if (!sf_take_lsu_fw(sf_fault_fw_hart[i], sf_fault_fw_addr[i]) && missing++ < 5)
        idscp_report::error(name, $sformatf(
                            "check segfw_lsu_fw_event: hart %0d's firewall fault at 0x%08h %s",
                            sf_fault_fw_hart[i],
                            sf_fault_fw_addr[i],
                            "without the load-store unit's firewall event"
                            ));
    end
    idscp_report::info(name, $sformatf(
                       "%0d firewall faults matched with their events, %0d not (%s %0d, %s %0d)",
                       sf_fault_fw_hart.size() - missing,
                       missing,
                       "faults committed in the load-store unit",
                       sf_n_fw_commit,
                       "events at the EMU's port",
                       sf_n_fw_emu
                       ));
  endfunction

  virtual task body();
    bit all_in;
    reset_and_boot();
    wait_verdicts(all_in);
    check_results();
    check_harts();
    check_fw_words();
    match_fw_events();
    $display("SEG/FW: %0d AXI requests accepted, %0d denied, %0d AR/AW checked; segment 10 %s",
             sf_n_accept, sf_n_deny, sf_n_ax,
             $sformatf("transactions device %0d, non-cacheable %0d, cacheable %0d", sf_n_cache[0],
                       sf_n_cache[1], sf_n_cache[2]));
    $display("SEG/FW: %0d compute DTCM writes blocked by the window, %0d written; faults: %s",
             sf_n_blocked, sf_n_written,
             $sformatf("load closed %0d, load denied %0d, store closed %0d, store window %0d",
                       sf_sb.n_load_closed, sf_sb.n_load_denied, sf_sb.n_store_closed,
                       sf_sb.n_store_window));
    void'(idscp_report::check(
        sf_errors == 0,
        name,
        $sformatf(
            "check segfw_probes: %0d errors of the probes (first ones above)", sf_errors)
    ));
    void'(idscp_report::check(
        sf_deny_open.size() == 0 && sf_ar_q.size() == 0 && sf_aw_q.size() == 0 &&
            sf_lsu_fw_cycle.size() == 0,
        name,
        $sformatf(
            "check segfw_open_at_end: %0d denials without event, %0d AR, %0d AW not sent, %s %0d",
            sf_deny_open.size(),
            sf_ar_q.size(),
            sf_aw_q.size(),
            "load-store-unit firewall events without a fault",
            sf_lsu_fw_cycle.size())
    ));
    void'(idscp_report::check(
        sf_n_cache[0] != 0 && sf_n_cache[1] != 0 && sf_n_cache[2] != 0 && sf_n_deny != 0 &&
            sf_n_blocked != 0,
        name,
        "check segfw_races: a kind of segment 10 transaction, a denial or a blocked write not seen"
    ));
  endtask

  protected task consume_sf();
    idscp_top_retire_item it;
    forever begin
      env.mon.out_mbx.get(it);
      sf_sb.check(it);
    end
  endtask

  // As idscp_top_sys_test::run(), with the records going to idscp_top_seg_fw_sb::check().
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
      consume_sf();
    join_none
    body();
    print_stats();
    env.final_check();
  endtask

endclass
