// idscp_cc_spike_test: base of the control-core tests compared with Spike (cc_replay_random,
// cc_replay_poison, cc_replay_redirect). run_spike() builds the program's Spike log
// (idscp_cc_spike_run), runs the program in the environment, whose scoreboard compares every
// record with the reference model and the final memory images, while a second retire monitor
// feeds idscp_cc_spike_sb, and then checks the ports: every write granted on the data TCM port
// is, in order, a retired TCM store with its address, byte enables and data (check store_port:
// a speculative value that reached a store's data or address, or a store that did not retire,
// shows there), and no fetch was granted in the program's forbidden ranges (check spec_fetch:
// targets that only a branch or JALR evaluated with an uncorrected raw word would reach). Both
// TCM responders log their grants for these checks and for the replay counts of the tests.
// Spike's files go to build/unit/<test>_<configuration>/spike, or to +cc_spike_dir=<folder>.
virtual class idscp_cc_spike_test extends idscp_dv_pkg::idscp_test;

  typedef logic [31:0] word_t;

  idscp_cc_env env;
  idscp_cc_spike_run spike;
  idscp_cc_spike_sb ssb;
  idscp_cc_retire_mon smon;
  idscp_cc_spike_progs sp;
  int unsigned passed = 0;
  int unsigned failed = 0;
  word_t forbid_lo[$];  // fetch ranges of the next program that no fetch may reach
  word_t forbid_hi[$];
  bit last_ran;  // the last run_spike() ran its program (its Spike log was built)

  function new(string name, idscp_cc_env env);
    string cfg_name;
    string spike_dir;
    super.new(name);
    this.env = env;
`ifdef IDSCP_BRINGUP_MIN
    cfg_name = "bringup_min";
`else
    cfg_name = "server_main";
`endif
    spike_dir = $sformatf("build/unit/%s_%s/spike", name, cfg_name);
    void'($value$plusargs("cc_spike_dir=%s", spike_dir));
    spike = new(name, spike_dir, idscp_cc_spike_progs::ToHost);
    smon = new("spike_mon", env.cvif);
    ssb = new("spike_sb", smon.out_mbx);
    sp = new(env.cfg);
  endfunction

  task start_monitors();
    fork
      smon.run();
      ssb.run();
    join_none
  endtask

  function void error(string check, string msg);
    idscp_dv_pkg::idscp_report::error(name, {"check ", check, ": ", msg});
  endfunction

  static function bit is_tcm(word_t a);
    idscp_pkg::region_e r = idscp_pkg::decode_region(a);
    return r == idscp_pkg::REGION_ITCM || r == idscp_pkg::REGION_DTCM;
  endfunction

  // Data-port writes against the retired TCM stores, in order.
  function void check_store_port(idscp_cc_program g);
    int unsigned k = 0;
    int unsigned n = 0;
    idscp_cc_retire_item st[$];
    foreach (ssb.records[i]) begin
      idscp_pkg::retire_t r = ssb.records[i].rec;
      if (!r.trap && r.mem_valid && r.mem_write && is_tcm(r.mem_addr)) st.push_back(ssb.records[i]);
    end
    foreach (env.dtcm.grants[i]) begin
      idscp_cc_tcm_resp::grant_rec_t w = env.dtcm.grants[i];
      idscp_pkg::retire_t r;
      logic [7:0] be;
      int unsigned nb;
      bit ok;
      if (!w.write) continue;
      n++;
      if (k >= st.size()) begin
        if (ssb.done)
          error("store_port", $sformatf(
                "%s: TCM write at 0x%08h (cycle %0d) with no retired store", g.name, w.addr, w.cycle
                ));
        continue;
      end
      r  = st[k].rec;
      nb = (r.mem_be == 4'hF) ? 4 : (r.mem_be == 4'h3) ? 2 : 1;
      be = 8'((1 << nb) - 1) << r.mem_addr[2:0];
      ok = (w.addr == r.mem_addr) && (w.be == be);
      for (int unsigned j = 0; j < nb; j++)
      if (w.wdata[8*(r.mem_addr[2:0]+j)+:8] !== r.mem_wdata[8*j+:8]) ok = 0;
      if (!ok) begin
        error("store_port", $sformatf(
              "%s: TCM write %0d at 0x%08h be %b data 0x%016h (cycle %0d); store retired: %s",
              g.name,
              k,
              w.addr,
              w.be,
              w.wdata,
              w.cycle,
              st[k].convert2string()
              ));
      end
      k++;
    end
    if (ssb.done && k != st.size()) begin
      error("store_port", $sformatf(
            "%s: %0d TCM stores retired, %0d written on the port", g.name, st.size(), k));
    end
  endfunction

  function void check_forbidden(idscp_cc_program g);
    foreach (env.itcm.grants[i]) begin
      foreach (forbid_lo[j]) begin
        if (env.itcm.grants[i].addr >= forbid_lo[j] && env.itcm.grants[i].addr < forbid_hi[j]) begin
          error("spec_fetch", $sformatf(
                "%s: fetch of 0x%08h (cycle %0d) in the forbidden range 0x%08h..0x%08h",
                g.name,
                env.itcm.grants[i].addr,
                env.itcm.grants[i].cycle,
                forbid_lo[j],
                forbid_hi[j]
                ));
        end
      end
    end
  endfunction

  // Runs one program against Spike and the model; ok when every check passed.
  task run_spike(idscp_cc_program g, output bit ok);
    idscp_spike_log log;
    bit env_ok;
    int unsigned errors_before = idscp_dv_pkg::idscp_report::num_errors;
    ok = 0;
    last_ran = 0;
    if (!spike.prepare(g, log)) begin
      failed++;
      forbid_lo.delete();
      forbid_hi.delete();
      return;
    end
    last_ran = 1;
    env.itcm.grants.delete();
    env.dtcm.grants.delete();
    env.itcm.log_grants = 1;
    env.dtcm.log_grants = 1;
    // The comparison starts once run_program() has reset the core for this program (records of
    // the previous program's end loop come before that).
    fork
      begin
        wait (env.sb.enabled);
        ssb.start(g, log);
      end
    join_none
    env.run_program(g, 0, env_ok);
    ssb.stop();
    if (!ssb.done && ssb.errors == 0) begin
      error(
          "spike", $sformatf(
          "%s: the comparison with Spike did not reach the end (%0d records)", g.name, ssb.compared
          ));
    end
    check_store_port(g);
    check_forbidden(g);
    idscp_dv_pkg::idscp_report::info(name, $sformatf(
                                     {
                                       "%s: %0d records compared with Spike, %0d exceptions,",
                                       " %0d interrupts (%0d records of their windows)"
                                     },
                                     g.name,
                                     ssb.compared,
                                     ssb.exceptions,
                                     ssb.interrupts,
                                     ssb.irq_skipped
                                     ));
    forbid_lo.delete();
    forbid_hi.delete();
    ok = env_ok && (idscp_dv_pkg::idscp_report::num_errors == errors_before);
    if (ok) passed++;
    else failed++;
  endtask

  // Resets the raw-word knobs the tests set directly (run_program copies only the others).
  function void clear_raw_knobs();
    env.knobs.raw_rand_pct = 0;
    env.knobs.raw_rand_gap = 0;
    env.knobs.raw_last_flip_cycle = 0;
    env.knobs.poison_all = 0;
    env.knobs.error_lo = '0;
    env.knobs.error_hi = '0;
  endfunction

  virtual function void report();
    idscp_dv_pkg::idscp_report::info(name, $sformatf(
                                     "%0d programs passed, %0d failed", passed, failed));
    if (passed == 0) error("programs", "no program passed");
  endfunction

endclass
