// idscp_top_trace_dbg_test: the instruction trace through the debug module's halts, resumes,
// single steps, abstract accesses, trigger halts and breakpoint exceptions, and restarts with
// halt on restart (trace chapter, "Items and classes" and Limits: a debug halt gives no record;
// a resume at another dpc is a discontinuity). The phases of top_dbg (the same programs and
// checks), traced in windows that the test opens and closes between its own APB accesses (no
// polling thread): the halt phase with every hart traced; for each hart h, its halt, abstract,
// step and trigger phases and its resume with hart h alone enabled (TR_CTRL.hart_en); the
// restart phase with every hart. Trace RAM in stop mode. Each window's reconstruction is
// compared with the retire records; a window not full is complete (every record of the
// interval traced, no other). Every hart must have traced instructions and exceptions (the
// step phase's ECALL, the trigger phase's breakpoint exceptions).
class idscp_top_trace_dbg_test extends idscp_top_dbg_test;

  idscp_top_trace_ctl ctl;

  function new(string name, idscp_top_env env);
    super.new(name, env);
    ctl = new("trace", env);
  endfunction

  virtual function void configure();
    super.configure();
    ctl.poll = 1'b0;
    ctl.stop_mode = 1'b1;
    ctl.expect_harts = 32'h1F;
    ctl.expect_traps = 32'h1F;
  endfunction

  virtual task before_release();
    super.before_release();
    ctl.filter.hart_en = 8'hFF;
    ctl.start_run(cc_img, cmp_img, hart_mask | 32'h1);
  endtask

  task trace_open(bit [7:0] harts);
    ctl.filter.hart_en = harts;
    ctl.open_window();
  endtask

  task trace_close();
    ctl.close_window();
    ctl.trace_enabled = 1'b0;
  endtask

  // The flow of top_dbg with the trace windows between its phases.
  virtual task body();
    entry[0] = BootAddr;
    for (int unsigned h = 1; h < MaxHarts; h++) entry[h] = cmp_entry;
    insert_filter();
    reset_and_boot();
    halt_phase();
    wait_work_done();
    trace_close();
    for (int unsigned h = 0; h < num_harts; h++) begin
      trace_open(8'(1 << h));
      halt_hart(h, "halt");
      abstract_phase(h);
      step_phase(h);
      trigger_phase(h);
      resume_hart(h, "halt");
      abstract_running(h);
      trace_close();
    end
    sba_phase();
    trace_open(8'hFF);
    restart_phase();
    trace_close();
    pslverr_phase("at the end");
    wait_work_done();
    for (int unsigned h = 1; h < num_harts; h++) send_cmd(h, CmdExit);
    send_cmd(0, CmdExit);
    wait_done();
    check_results();
    begin
      idscp_axi_pkg::axi_resp_e resp;
      word_t v;
      env.host.read32(MboxResult, v, resp);
      void'(idscp_report::check(
          v == lfsr_result(
              0
          ),
          name,
          $sformatf(
              "control-core result 0x%08h, expected 0x%08h", v, lfsr_result(0))
      ));
    end
    foreach (checks[c]) begin
      idscp_report::info(name, $sformatf("category %s: %0d checks", c, checks[c]));
      void'(idscp_report::check(checks[c] > 0, name, $sformatf("category %s ran no check", c)));
    end
  endtask

  virtual task run();
    ctl.start();
    super.run();
    ctl.final_checks();
  endtask

endclass
