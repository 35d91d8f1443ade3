// idscp_top_rand_mt_dcoff_test: the random multi-hart programs of top_rand_mt with the D-cache
// disabled (server-main: harts 1..4, bring-up: harts 1 and 2). Before each boot release the
// testbench writes DC_CTRL (status block, register chapter: [0] D-cache enable, [1] prefetch
// enable) through the AXI subordinate with the enable bit 0 and the prefetch bit 1, and reads it
// back. The D-cache chapter then treats every cacheable segment as non-cacheable: loads go
// through the uncached port after commit, stores through the store buffer, and no line is filled
// or prefetched (the prefetcher serves cacheable demand loads only). Runs: rand_mt_1 (traps) and
// rand_mt_2 (traps and interrupts on every compute hart), each with its own AXI profile and the
// control-core firmware rand_cc_mt<n>_1 / _2 of top_rand_mt. Checks: every record of every hart
// against the reference model and Spike (as top_rand_mt), the DTCM blocks read back, the AXI
// checks of idscp_top_axi_sb, and (idscp_top_dcoff_axi_sb) no transaction of the D-cache's fill
// source and at least MinUncached uncached loads of the cacheable segment 8 in each run.
class idscp_top_rand_mt_dcoff_test extends idscp_top_rand_mt_test;

  localparam word_t DcCtrlAddr = idscp_pkg::SharedRegBase + 32'h3000 +
      word_t'(idscp_regmap_pkg::STATUS_DC_CTRL);
  // D-cache disabled, prefetch enable left set: the disabled cache must not prefetch either.
  localparam word_t DcCtrlOff = 32'h2;
  localparam int unsigned MinUncached = 100;

  idscp_top_dcoff_axi_sb dcoff_sb;
  int unsigned unc_at_start;

  function new(string name, idscp_top_env env);
    super.new(name, env);
    dcoff_sb   = new("axi_sb", env.axi_mem, env.mem, env.sb, env.cfg.num_cmp_harts);
    env.axi_sb = dcoff_sb;
  endfunction

  virtual function void configure();
    super.configure();
    // Two of the three runs of top_rand_mt: without and with interrupts.
    void'(runs.pop_back());
    void'(irq_run.pop_back());
  endfunction

  virtual task before_release();
    word_t v;
    idscp_axi_pkg::axi_resp_e resp;
    env.host.write32(DcCtrlAddr, DcCtrlOff, resp);
    void'(idscp_report::check(
        resp == idscp_axi_pkg::AXI_RESP_OKAY,
        name,
        $sformatf(
            "check dcoff_ctrl_write: DC_CTRL write answered %0d", resp)
    ));
    env.host.read32(DcCtrlAddr, v, resp);
    void'(idscp_report::check(
        resp == idscp_axi_pkg::AXI_RESP_OKAY && v == DcCtrlOff,
        name,
        $sformatf(
            "check dcoff_ctrl_read: DC_CTRL reads 0x%0h (resp %0d), written 0x%0h",
            v,
            resp,
            DcCtrlOff)
    ));
    void'(idscp_report::check(
        dcoff_dc_enable === 1'b0,
        name,
        "check dcoff_enable_low: dc_enable is not 0 after the DC_CTRL write"
    ));
    unc_at_start = dcoff_sb.num_unc_cacheable;
  endtask

  virtual task run_finished(int unsigned i);
    int unsigned n;
    super.run_finished(i);
    n = dcoff_sb.num_unc_cacheable - unc_at_start;
    idscp_report::info(name, $sformatf(
                       "run %0d: %0d uncached loads and %0d store-buffer writes of cacheable %s",
                       i,
                       n,
                       dcoff_sb.num_sb_cacheable,
                       "segments so far; D-cache fills 0 expected"
                       ));
    void'(idscp_report::check(
        n >= MinUncached,
        name,
        $sformatf(
            "check dcoff_uncached_seen: run %0d: %0d uncached loads of a cacheable segment, %s %0d",
            i,
            n,
            "at least",
            MinUncached)
    ));
    void'(idscp_report::check(
        dcoff_dc_enable === 1'b0,
        name,
        $sformatf(
            "check dcoff_enable_low: dc_enable is not 0 at the end of run %0d", i)
    ));
  endtask

endclass
