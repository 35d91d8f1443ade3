// idscp_top_wdt_reboot_test: a watchdog reset at the top level (server-main; firmware
// wdt_reboot_cc on the control core alone, constants of wdt_reboot_test.h). The firmware
// configures and locks the watchdog and stops kicking; at the stage-2 expiry the SoC reset model
// of idscp_tb_sys_if answers wdt_reset_req_o with rst_core_ni alone (never rst_aon_ni), after a
// random delay and at a random phase. This class then boots the complex again as the SoC does
// (TCM images loaded through the AXI subordinate, BOOT_CTRL release) and the firmware checks
// RESET_CAUSE (stage 2, missed harts 1 and 2, count 1), the watchdog configuration, lock and
// STATUS kept through the core reset, and clears RESET_CAUSE. This class checks, with the
// expected values of doc/units/wdt.rst and doc/integration.rst (Reset sequence):
// * exactly one watchdog reset, rst_aon_ni never asserted after power-on;
// * wdt_reset_req_o falls 3 to 4 clk_aon cycles after rst_core_ni falls (while rst_core_ni is
//   still low) and stays low after the reboot (no kick, no second expiry);
// * the firmware's verdict of the second boot, its phase marker, and no verdict of the first
//   boot; the retire stream of the second boot against the reference model.
class idscp_top_wdt_reboot_test extends idscp_top_sys_test;

  // wdt_reboot_test.h
  localparam word_t PhaseWait = 32'h92;
  localparam word_t PhaseEnd = 32'h9F;
  localparam int unsigned AuxCause = 0;
  localparam int unsigned AuxStatus = 1;
  localparam int unsigned AuxCleared = 2;
  localparam realtime AonNs = 10.0;  // tb_top: clk_aon period
  localparam int unsigned MaxWaitCycles = 200000;

  function new(string name, idscp_top_env env);
    super.new(name, env);
  endfunction

  virtual function void configure();
    cc_prog = "wdt_reboot_cc";
    // No compute hart runs: the firmware's image stands in for the compute image.
    cmp_prog = "wdt_reboot_cc";
    hart_mask = 0;
    max_cycles = 400000;
  endfunction

  function void dump_log();
    foreach (wdt_rb_log[i]) $display("wdt_reboot log: %s", wdt_rb_log[i]);
  endfunction

  // The SoC's boot flow after rst_core_ni alone: fresh models, the images, the release.
  task reboot();
    prepare_models();
    env.wait_cycles(5);
    load_tcm(cc_img);
    load_tcm(cmp_img);
    before_release();
    env.host.release_boot();
    release_cycle = env.cycle();
    idscp_report::info(name, $sformatf(
                       "boot release after the watchdog reset at cycle %0d", release_cycle));
  endtask

  virtual task body();
    bit all_in;
    int unsigned n;
    word_t v;
    reset_and_boot();
    env.sys.soc_wdt_reset = 1'b1;
    n = 0;
    while ((env.sys.soc_resets == 0) && (n < MaxWaitCycles)) begin
      env.wait_cycles(1);
      n++;
    end
    if (env.sys.soc_resets == 0) begin
      idscp_report::error(name, "no watchdog reset request within the wait");
      dump_log();
      return;
    end
    wait (env.sys.rst_core_n === 1'b1);
    idscp_report::info(name, $sformatf(
                       {
                         "reset request at %0t, rst_core_ni low at %0t, request low at %0t,",
                         " released at %0t"
                       },
                       env.sys.soc_req_rise_t,
                       env.sys.soc_rst_fall_t,
                       env.sys.soc_req_fall_t,
                       env.sys.soc_rst_rise_t
                       ));
    void'(idscp_report::check(
        (env.sys.soc_req_fall_t > env.sys.soc_rst_fall_t) &&
        (env.sys.soc_req_fall_t - env.sys.soc_rst_fall_t >= 3.0 * AonNs - 2.5) &&
        (env.sys.soc_req_fall_t - env.sys.soc_rst_fall_t <= 4.0 * AonNs + 2.5) &&
        (env.sys.soc_req_fall_t < env.sys.soc_rst_rise_t),
        name,
        $sformatf(
            {
              "wdt_reset_req_o fell %0t after rst_core_ni fell (chapter: 3 to 4 clk_aon cycles,",
              " before the release)"
            },
            env.sys.soc_req_fall_t - env.sys.soc_rst_fall_t)
    ));
    if (env.sys.soc_req_fall_t > env.sys.soc_rst_fall_t) begin
      print_figure("wdt_reset_req_o fall after rst_core_ni fall",
                   longint'((env.sys.soc_req_fall_t - env.sys.soc_rst_fall_t) * 1000.0), "ps");
    end
    reboot();
    wait_verdicts(all_in);
    check_results();
    read_word(MarkBase, v);
    void'(idscp_report::check(
        v == PhaseEnd, name, $sformatf("firmware stopped in phase 0x%0h", v)
    ));
    read_word(AuxBase + 4 * AuxCause, v);
    idscp_report::info(name, $sformatf("RESET_CAUSE after the reboot 0x%08h", v));
    read_word(AuxBase + 4 * AuxStatus, v);
    idscp_report::info(name, $sformatf("STATUS after the reboot 0x%08h", v));
    void'(idscp_report::check(
        env.sys.soc_resets == 1,
        name,
        $sformatf(
            "%0d watchdog resets, expected 1", env.sys.soc_resets)
    ));
    void'(idscp_report::check(
        env.sys.soc_aon_resets == 0,
        name,
        $sformatf(
            "rst_aon_ni asserted %0d times after power-on", env.sys.soc_aon_resets)
    ));
    void'(idscp_report::check(
        env.sys.wdt_reset_req === 1'b0, name, "wdt_reset_req_o high at the end (no kick)"
    ));
    if (idscp_report::failed()) dump_log();
  endtask

endclass
