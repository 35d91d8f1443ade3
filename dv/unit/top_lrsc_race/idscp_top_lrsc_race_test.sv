// idscp_top_lrsc_race_test: LR.W / SC.W on every compute hart while other cores write the
// granules with no program order between their writes and the harts' LR and SC (server-main:
// harts 1..4, bring-up: harts 1 and 2; programs lrsc_race_cmp_<n> and lrsc_race_cc_<n>,
// constants of lrsc_race_test.h). Each hart runs RACE_ITERS iterations of LR.W, a wait of varying
// length, SC.W on its own granule; three kinds of writer write the granules and the neighbouring
// words at unrelated times: the control core (word and byte stores), the other compute harts
// (word stores after some of their own SCs) and this class through the AXI subordinate (word and
// byte writes at random gaps). The expected SC results follow the TCM chapter (Reservations): an
// SC succeeds iff no write to the granule (any port, any size) was granted between the hart's LR
// and its SC; a write to the neighbouring word does not clear the reservation. The probes
// (idscp_top_lrsc_race_probes.svh) observe the grant cycle of every LR, SC and write and apply
// that rule; their verdict is compared with the sc_fail bit of each TCM response, with the SC's
// result in the retire record (idscp_top_lrsc_race_sb: checks race_sc_result, race_lr_value) and
// with the result words the harts store (check race_res_word). Every record is compared with the
// reference model (SC outcomes and LR values from the grant-level model, see the scoreboard);
// the DTCM blocks are read back (granules and neighbouring words against the grant-level model's
// final values). Two runs with different AXI timing. The test requires every case to occur in
// each configuration: SCs that succeed, that succeed with a neighbouring write between LR and
// SC, and that fail through a write of each writer kind (check race_cases).
class idscp_top_lrsc_race_test extends idscp_top_rand_test;

  // lrsc_race_test.h
  localparam int unsigned Iters = 40;
  localparam word_t ResOffset = 32'h40;
  localparam int unsigned BlockHarts = 4;  // blocks read back (1 KB, both configurations)
  // Subordinate writes: a gap of ExtGapMin .. ExtGapMin + ExtGapSpan cycles between them.
  localparam int unsigned ExtGapMin = 20;
  localparam int unsigned ExtGapSpan = 200;
  // Cases each configuration must show (per kind, over both runs).
  localparam int unsigned MinCases = 3;

  idscp_top_lrsc_race_sb race_sb;
  bit ext_stop;
  bit ext_busy;
  int unsigned ext_writes = 0;
  int unsigned n_ok = 0;
  int unsigned n_ok_nb = 0;
  int unsigned n_fail[race_writer_e];
  int unsigned n_fail_none = 0;
  int unsigned sc_log_done = 0;
  longint unsigned min_lr_to_w = 0;
  longint unsigned min_w_to_sc = 0;

  function new(string name, idscp_top_env env);
    super.new(name, env);
    race_sb = new("retire_sb", env.mem, env.cov);
    env.sb = race_sb;
    env.axi_sb.retire_sb = race_sb;
    n_fail[RACE_W_CC] = 0;
    n_fail[RACE_W_EXT] = 0;
    n_fail[RACE_W_OTHER_HART] = 0;
    n_fail[RACE_W_OWN_HART] = 0;
  endfunction

  virtual function void configure();
    int unsigned n = env.cfg.num_cmp_harts;
    int unsigned mask = ((1 << n) - 1) << 1;
    string sfx = $sformatf("_%0d", n);
    if (n != 2 && n != 4) idscp_report::fatal(name, $sformatf("no programs for %0d harts", n));
    add_run({"lrsc_race_cc", sfx}, {"lrsc_race_cmp", sfx}, CmpEntryExt, mask, 0);
    add_run({"lrsc_race_cc", sfx}, {"lrsc_race_cmp", sfx}, CmpEntryExt, mask, 1);
    foreach (runs[i]) begin
      runs[i].use_spike = 1'b0;
      add_check(i, RaceBlockBase, RaceBlockBytes * BlockHarts);
    end
    run_cycles = 400000;
  endfunction

  static function word_t gran(int unsigned h);
    return RaceBlockBase + RaceBlockBytes * (h - 1);
  endfunction

  // Writes of the AXI subordinate to the granules and neighbouring words of the started harts:
  // word writes and byte writes, at random gaps, until the run's harts have finished.
  task ext_writer();
    int unsigned k = 0;
    ext_busy = 1'b1;
    while (!ext_stop) begin
      int unsigned h;
      word_t a;
      logic [31:0] d[$];
      logic [3:0] s[$];
      idscp_axi_pkg::axi_resp_e resp;
      env.wait_cycles(ExtGapMin + $urandom % ExtGapSpan);
      if (ext_stop) break;
      do h = 1 + $urandom % env.cfg.num_cmp_harts; while (!hart_mask[h]);
      a = gran(h) + (($urandom % 3 == 2) ? 4 : 0);
      d.push_back(32'hEE00_0000 | k);
      s.push_back(($urandom % 2) ? 4'hF : 4'h4);
      env.host.write_burst(a, d, s, idscp_axi_pkg::AXI_BURST_INCR, 3'd2, resp);
      void'(idscp_report::check(
          resp == idscp_axi_pkg::AXI_RESP_OKAY,
          name,
          $sformatf(
              "check race_ext_write: subordinate write of 0x%08h answered %0d", a, resp)
      ));
      ext_writes++;
      k++;
    end
    ext_busy = 1'b0;
  endtask

  virtual task run_started(int unsigned i);
    ext_stop = 1'b0;
    fork
      ext_writer();
    join_none
  endtask

  // The SCs of run i (log entries first .. last - 1): case counts, the result words against the
  // verdicts in each hart's order, the number of SC and LR records the scoreboard checked.
  task check_run(int unsigned i, int unsigned first, int unsigned last);
    race_sc_t per_hart[MaxHarts][$];
    for (int unsigned k = first; k < last; k++) begin
      race_sc_t s = race_sc_log[k];
      per_hart[s.hart].push_back(s);
      if (s.ok && s.neighbour_writes != 0) n_ok_nb++;
      if (s.ok) n_ok++;
      else if (s.clear_writer >= 0) begin
        race_writer_e w = race_writer_e'(s.clear_writer);
        longint unsigned a = s.clear_cycle - s.lr_cycle;
        longint unsigned b = s.sc_cycle - s.clear_cycle;
        n_fail[w]++;
        if (min_lr_to_w == 0 || a < min_lr_to_w) min_lr_to_w = a;
        if (min_w_to_sc == 0 || b < min_w_to_sc) min_w_to_sc = b;
      end else n_fail_none++;
    end
    for (int unsigned h = 1; h < MaxHarts; h++) begin
      if (!hart_mask[h]) continue;
      void'(idscp_report::check(
          race_sb.sc_checked[h] == Iters && per_hart[h].size() == Iters,
          name,
          $sformatf(
              "check race_sc_count: run %0d hart %0d: %0d SC grants, %0d SC records, expected %0d",
              i,
              h,
              per_hart[h].size(),
              race_sb.sc_checked[h],
              Iters)
      ));
      void'(idscp_report::check(
          race_sb.lr_checked[h] == Iters,
          name,
          $sformatf(
              "check race_lr_count: run %0d hart %0d: %0d LR records checked, expected %0d",
              i,
              h,
              race_sb.lr_checked[h],
              Iters)
      ));
      foreach (per_hart[h][k]) begin
        word_t v;
        word_t want = per_hart[h][k].ok ? 32'd0 : 32'd1;
        read_word(gran(h) + ResOffset + 4 * k, v);
        void'(idscp_report::check(
            v == want,
            name,
            $sformatf(
                "check race_res_word: run %0d hart %0d iteration %0d: result word %0d, %s %0d",
                i,
                h,
                k,
                v,
                "the reservation rule gives",
                want)
        ));
      end
    end
  endtask

  task read_word(word_t addr, output word_t v);
    idscp_axi_pkg::axi_resp_e resp;
    env.host.read32(addr, v, resp);
    void'(idscp_report::check(
        resp == idscp_axi_pkg::AXI_RESP_OKAY,
        name,
        $sformatf(
            "check race_readback: subordinate read of 0x%08h answered %0d", addr, resp)
    ));
  endtask

  virtual task run_finished(int unsigned i);
    ext_stop = 1'b1;
    while (ext_busy) env.wait_cycles(1);
    check_run(i, sc_log_done, race_sc_log.size());
    sc_log_done = race_sc_log.size();
    // The granules' final values: the grant-level model's (the DTCM read-back compares them).
    foreach (race_mem[a]) env.mem.write(a, race_mem[a], 4);
    foreach (race_sb.sc_checked[h]) begin
      race_sb.sc_checked[h] = 0;
      race_sb.lr_checked[h] = 0;
    end
  endtask

  virtual function void check_totals();
    idscp_report::info(name, $sformatf(
                       {
                         "SC results: %0d successes (%0d with a neighbouring write between LR and",
                         " SC), failures by a write of the control core %0d, the subordinate %0d,",
                         " another hart %0d, the hart itself %0d, without a write %0d; %0d",
                         " subordinate writes; shortest LR grant to clearing write %0d cycles,",
                         " clearing write to SC grant %0d cycles; %0d cmpd SC responses checked"
                       },
                       n_ok,
                       n_ok_nb,
                       n_fail[RACE_W_CC],
                       n_fail[RACE_W_EXT],
                       n_fail[RACE_W_OTHER_HART],
                       n_fail[RACE_W_OWN_HART],
                       n_fail_none,
                       ext_writes,
                       min_lr_to_w,
                       min_w_to_sc,
                       race_rsp_checked
                       ));
    void'(idscp_report::check(
        n_ok >= MinCases && n_ok_nb >= MinCases && n_fail[RACE_W_CC] >= MinCases &&
            n_fail[RACE_W_EXT] >= MinCases && n_fail[RACE_W_OTHER_HART] >= MinCases,
        name,
        $sformatf(
            "check race_cases: fewer than %0d of a case (see the SC results line)", MinCases)
    ));
    void'(idscp_report::check(
        n_fail_none == 0 && n_fail[RACE_W_OWN_HART] == 0,
        name,
        $sformatf(
            "check race_no_other_clear: %0d SCs failed without a write, %0d after the hart's own",
            n_fail_none,
            n_fail[RACE_W_OWN_HART])
    ));
    void'(idscp_report::check(
        race_errors == 0 && race_rsp_checked == race_sc_log.size(),
        name,
        $sformatf(
            "check race_sc_fail_bit: %0d cmpd SC responses checked of %0d SCs, %0d probe errors",
            race_rsp_checked,
            race_sc_log.size(),
            race_errors)
    ));
  endfunction

  // ------------------------------------------------------------------------------ run
  protected task consume();
    idscp_top_retire_item it;
    forever begin
      env.mon.out_mbx.get(it);
      race_sb.check(it);
    end
  endtask

  // As idscp_top_rand_test::run(), with the retire records going to idscp_top_lrsc_race_sb.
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
    check_totals();
  endtask

endclass
