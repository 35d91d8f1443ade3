// idscp_top_sys_test: base test of the top-level tests of the system units. It installs the
// scoreboard idscp_top_sys_sb (interrupts, unit access faults and run-controller restarts
// applied to the reference model) in the environment before the run, turns the Spike
// comparison off (Spike models none of these units) and adds utilities: mailbox reads through the
// AXI subordinate and the print format of the measured figures, which names the make command
// that measured them. run() starts the environment's components as idscp_top_env::run() does,
// except that the retire records go to idscp_top_sys_sb::check() (the environment's own loop
// calls the base class's check, which is not virtual).
class idscp_top_sys_test extends idscp_top_test;

  localparam word_t CcPass = 32'h1;

  idscp_top_sys_sb sys_sb;
  string make_cmd;
  int unsigned verdict_grace_cycles = 20000;

  function new(string name, idscp_top_env env);
    super.new(name, env);
    make_cmd = $sformatf("make test TESTS=%s", name);
    sys_sb = new("retire_sb", env.mem, env.cov);
    env.sb = sys_sb;
    env.axi_sb.retire_sb = sys_sb;
    use_spike = 1'b0;
  endfunction

  // A word of the TCMs read through the AXI subordinate; an error response fails the test.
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

  // Like idscp_top_test::wait_done(), but a failing control-core verdict ends the wait at once
  // (the compute harts may wait for the firmware forever then): the verdict's failure number is
  // reported and the harts get verdict_grace_cycles more to finish. Returns 1 when every
  // verdict arrived.
  task wait_verdicts(output bit all_in);
    while (!all_done() && env.cycle() <= max_cycles) begin
      env.wait_cycles(1);
      if (env.sb.cc_status_seen && env.sb.cc_status_value != CcPass) break;
    end
    if (env.sb.cc_status_seen && env.sb.cc_status_value != CcPass) begin
      idscp_report::error(name, $sformatf(
                          "control-core firmware failed its check %0d", env.sb.cc_status_value >> 1
                          ));
      env.wait_cycles(verdict_grace_cycles);
    end
    all_in = all_done();
    if (!all_in)
      idscp_report::error(name, $sformatf(
                          "not finished after %0d cycles (control-core verdict %0d, tohost %b)",
                          env.cycle(),
                          env.sb.cc_status_seen,
                          tohost_mask()
                          ));
    env.wait_cycles(drain_cycles);
  endtask

  function int unsigned tohost_mask();
    int unsigned m = 0;
    for (int unsigned h = 1; h < MaxHarts; h++) if (env.sb.tohost_seen[h]) m |= 1 << h;
    return m;
  endfunction

  protected task consume();
    idscp_top_retire_item it;
    forever begin
      env.mon.out_mbx.get(it);
      sys_sb.check(it);
    end
  endtask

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
      consume();
    join_none
    body();
    print_stats();
    env.final_check();
  endtask

  function void print_figure(string what, longint unsigned value, string unit);
    $display("%s: %0d %s (%s)", what, value, unit, make_cmd);
  endfunction

endclass
