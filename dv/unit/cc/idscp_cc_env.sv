// idscp_cc_env: environment of the control-core unit testbench. One memory image serves every
// responder of the design (both TCM ports, both memory ports, both register-bus ports); the
// reference model has its own image loaded with the same program. run_program() resets the core,
// loads both images, releases reset and runs until the core retires the program's end address,
// then compares the final images. An optional abort cycle asserts reset in the middle.
class idscp_cc_env extends idscp_dv_pkg::idscp_env;

  localparam int unsigned ResetCycles = 5;
  localparam int unsigned IdleLimit = 5000;  // cycles without a retirement: hang
  localparam int unsigned DrainCycles = 40;

  virtual idscp_cc_ctrl_if cvif;
  idscp_cfg_pkg::cfg_t cfg;
  idscp_ref_pkg::idscp_ref_mem dut_img;
  idscp_ref_pkg::idscp_ref_mem ref_img;
  idscp_ref_pkg::idscp_ref_hart model;
  idscp_cc_knobs knobs;
  idscp_cc_tcm_resp itcm;
  idscp_cc_tcm_resp dtcm;
  idscp_cc_mem_resp imem;
  idscp_cc_mem_resp dmem;
  idscp_cc_rb_resp rbs;
  idscp_cc_rb_resp rbp;
  idscp_cc_irq_drv irq;
  idscp_cc_retire_mon mon;
  idscp_cc_scoreboard sb;
  int unsigned num_programs = 0;
  int unsigned num_failed = 0;
  int unsigned bus_err_cycles = 0;  // cycles with bus_err_o high (out of reset)

  function new(string name, idscp_cfg_pkg::cfg_t cfg, virtual idscp_cc_ctrl_if cvif,
               virtual idscp_cc_tcm_if itcm_vif, virtual idscp_cc_tcm_if dtcm_vif,
               virtual idscp_cc_mem_if imem_vif, virtual idscp_cc_mem_if dmem_vif,
               virtual idscp_cc_rb_if rbs_vif, virtual idscp_cc_rb_if rbp_vif);
    super.new(name);
    this.cfg = cfg;
    this.cvif = cvif;
    knobs = new();
    dut_img = new(cfg);
    ref_img = new(cfg);
    model = new("cc_model", 1'b1, ref_img, 0);
    itcm = new("itcm", itcm_vif, cvif, dut_img, knobs, 1'b1);
    dtcm = new("dtcm", dtcm_vif, cvif, dut_img, knobs, 1'b0);
    imem = new("imem", imem_vif, cvif, dut_img, knobs, 1'b1);
    dmem = new("dmem", dmem_vif, cvif, dut_img, knobs, 1'b0);
    rbs = new("rbs", rbs_vif, cvif, dut_img, knobs, 1'b0);
    rbp = new("rbp", rbp_vif, cvif, dut_img, knobs, 1'b1);
    irq = new("irq", cvif);
    mon = new("retire_mon", cvif);
    sb = new("cc_sb", mon.out_mbx, model, irq);
  endfunction

  virtual task run();
    cvif.rst_n = 1'b0;
    cvif.fetch_enable = 1'b0;
    cvif.boot_addr = '0;
    cvif.dbg_req = '0;
    cvif.dbg_trig = '0;
    fork
      itcm.run();
      dtcm.run();
      imem.run();
      dmem.run();
      rbs.run();
      rbp.run();
      irq.run();
      mon.run();
      sb.run();
      bus_err_mon();
    join_none
  endtask

  // Counts the cycles of bus_err_o: one per posted register-bus store answered with an error.
  task bus_err_mon();
    forever begin
      @(negedge cvif.clk_i);
      if (cvif.rst_n === 1'b1) begin
        if (cvif.bus_err === 1'b1) bus_err_cycles++;
        else if (cvif.bus_err !== 1'b0)
          idscp_dv_pkg::idscp_report::error(name, "bus_err_o unknown");
      end
    end
  endtask

  task wait_cycles(int unsigned n);
    repeat (n) @(negedge cvif.clk_i);
  endtask

  task reset_core();
    @(negedge cvif.clk_i);
    cvif.rst_n = 1'b0;
    cvif.fetch_enable = 1'b0;
    sb.enabled = 0;
    wait_cycles(ResetCycles);
  endtask

  // Compares the design's final image with the model's over every byte either has written.
  function void compare_images(string pname);
    int unsigned diffs = 0;
    foreach (ref_img.bytes[a]) begin
      if (dut_img.read8(a) !== ref_img.bytes[a]) begin
        if (diffs < 5)
          idscp_dv_pkg::idscp_report::error(name, $sformatf(
                                            "%s: memory 0x%08h = 0x%02h, model 0x%02h",
                                            pname,
                                            a,
                                            dut_img.read8(
                                                a
                                            ),
                                            ref_img.bytes[a]
                                            ));
        diffs++;
      end
    end
    foreach (dut_img.bytes[a]) begin
      if (!ref_img.bytes.exists(a) && dut_img.bytes[a] !== ref_img.fill_byte) begin
        if (diffs < 5)
          idscp_dv_pkg::idscp_report::error(
              name, $sformatf(
              "%s: memory 0x%08h = 0x%02h written by the design only", pname, a, dut_img.bytes[a]));
        diffs++;
      end
    end
    if (diffs != 0) begin
      idscp_dv_pkg::idscp_report::error(name, $sformatf("%s: %0d bytes differ", pname, diffs));
    end
  endfunction

  // Runs one program. abort_cycle > 0: reset the core that many cycles after the start and
  // return without the end checks. Returns 1 when the program passed.
  task run_program(idscp_cc_program prog, longint unsigned abort_cycle = 0, output bit passed);
    longint unsigned start;
    longint unsigned last_retired_cycle;
    int unsigned last_retired;
    int unsigned errors_before = idscp_dv_pkg::idscp_report::num_errors;
    int unsigned errs_start;
    int unsigned pulses_start;
    int unsigned store_errs;
    int unsigned pulses;
    reset_core();
    dut_img.clear();
    ref_img.clear();
    dut_img.copy_from(prog.init);
    ref_img.copy_from(prog.init);
    dut_img.err_ranges = prog.init.err_ranges;
    ref_img.err_ranges = prog.init.err_ranges;
    // Responder-only error ranges: store errors of posted register-bus stores, which the model
    // does not see (the core retires such a store and reports the error on bus_err_o).
    foreach (prog.dut_errs.err_ranges[i]) dut_img.err_ranges.push_back(prog.dut_errs.err_ranges[i]);
    knobs.tcm_ready_pct = prog.knobs.tcm_ready_pct;
    knobs.fetch_ready_pct = prog.knobs.fetch_ready_pct;
    knobs.mem_ready_pct = prog.knobs.mem_ready_pct;
    knobs.mem_lat_min = prog.knobs.mem_lat_min;
    knobs.mem_lat_max = prog.knobs.mem_lat_max;
    knobs.rb_ready_pct = prog.knobs.rb_ready_pct;
    knobs.rb_lat_min = prog.knobs.rb_lat_min;
    knobs.rb_lat_max = prog.knobs.rb_lat_max;
    knobs.rb_pipelined = prog.knobs.rb_pipelined;
    knobs.rb_depth = prog.knobs.rb_depth;
    knobs.raw_flip_lo = prog.knobs.raw_flip_lo;
    knobs.raw_flip_hi = prog.knobs.raw_flip_hi;
    knobs.raw_flip_bit = prog.knobs.raw_flip_bit;
    model.reset(prog.boot);
    irq.reset();
    irq.rand_mask   = prog.rand_irq_mask;
    irq.rand_period = prog.rand_irq_period;
    begin
      idscp_cc_retire_item it;
      while (mon.out_mbx.try_get(it));
    end
    cvif.boot_addr = prog.boot;
    start = cvif.cycle;
    errs_start = rbs.num_store_errs + rbp.num_store_errs;
    pulses_start = bus_err_cycles;
    rbs.peak_outstanding = 0;
    rbp.peak_outstanding = 0;
    sb.start(prog, start);
    num_programs++;
    @(negedge cvif.clk_i);
    cvif.rst_n = 1'b1;
    // Fetch enable with the reset release or prog.fetch_enable_delay cycles later; the core
    // must neither request an instruction nor retire before it.
    repeat (prog.fetch_enable_delay) begin
      @(negedge cvif.clk_i);
      if (itcm.vif.req_valid !== 1'b0 || imem.vif.req_valid !== 1'b0 || sb.retired != 0) begin
        idscp_dv_pkg::idscp_report::error(
            name, $sformatf("%s: fetch or retirement before fetch enable", prog.name));
      end
    end
    cvif.fetch_enable = 1'b1;
    last_retired = 0;
    last_retired_cycle = cvif.cycle;
    while (!sb.done) begin
      @(negedge cvif.clk_i);
      if (sb.retired != last_retired) begin
        last_retired = sb.retired;
        last_retired_cycle = cvif.cycle;
      end
      if (abort_cycle != 0 && cvif.cycle - start >= abort_cycle) begin
        idscp_dv_pkg::idscp_report::info(
            name, $sformatf(
            "%s: reset after %0d cycles, %0d retired", prog.name, cvif.cycle - start, sb.retired));
        reset_core();
        passed = 1;
        return;
      end
      if (cvif.cycle - last_retired_cycle > IdleLimit) begin
        idscp_dv_pkg::idscp_report::error(name, $sformatf(
                                          {
                                            "%s: no retirement for %0d cycles (hang),",
                                            " last pc 0x%08h, %0d retired"
                                          },
                                          prog.name,
                                          IdleLimit,
                                          model.pc,
                                          sb.retired
                                          ));
        break;
      end
      if (cvif.cycle - start > prog.max_cycles) begin
        idscp_dv_pkg::idscp_report::error(
            name, $sformatf("%s: cycle limit %0d reached", prog.name, prog.max_cycles));
        break;
      end
    end
    sb.print_stats(cvif.cycle);
    sb.enabled = 0;
    if (sb.done && !sb.failed) begin
      wait_cycles(DrainCycles);
      compare_images(prog.name);
      // Every store the responders answered with an error was a posted register-bus store
      // (the model has no such error, so any other store would have diverged): one bus_err_o
      // cycle each, and as many as the program planned.
      store_errs = rbs.num_store_errs + rbp.num_store_errs - errs_start;
      if (knobs.rb_pipelined) begin
        idscp_dv_pkg::idscp_report::info(name, $sformatf(
                                         "%s: register-bus requests outstanding at most: %0d %0d",
                                         prog.name,
                                         rbs.peak_outstanding,
                                         rbp.peak_outstanding
                                         ));
      end
      pulses = bus_err_cycles - pulses_start;
      if (pulses != store_errs) begin
        idscp_dv_pkg::idscp_report::error(
            name, $sformatf(
            "%s: %0d bus_err_o cycles, %0d store error responses", prog.name, pulses, store_errs));
      end
      if (store_errs != prog.exp_store_errs) begin
        idscp_dv_pkg::idscp_report::error(
            name, $sformatf(
            "%s: %0d store error responses, %0d planned", prog.name, store_errs, prog.exp_store_errs
            ));
      end
    end
    passed = (idscp_dv_pkg::idscp_report::num_errors == errors_before);
    if (!passed) num_failed++;
    idscp_dv_pkg::idscp_report::info(name, $sformatf(
                                     "program %s: %s", prog.name, passed ? "passed" : "FAILED"));
  endtask

endclass
