// tb_cmp_directed: directed compute-core tests, each phase from reset and checked instruction by
// instruction against the reference model: dependencies through every forwarding distance,
// load-use and multiply chains; mispredicts on one hart while the others run; call chains
// deeper than the return stack; RVC straddling fetch blocks; misaligned traps and access faults
// (closed segment, private segment, ITCM and firewall stores, error and poison responses, AMO
// and LR outside the DTCM, fetch faults); WFI wake and one interrupt kind per hart; divider
// contention with a restart of one hart; register-file parity stop through rf_inject_i and
// restart; FENCE and FENCE.I (last, see the report).
`include "idscp_tb_cfg.svh"

module tb_cmp_directed;
  import idscp_cmp_tb_pkg::*;

  localparam idscp_cfg_pkg::cfg_t Cfg = `IDSCP_TB_CFG;
  localparam int unsigned N = Cfg.num_cmp_harts;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  idscp_cmp_tb_if tb (.clk_i(clk));
  idscp_cmp_tb_dut u_dut (.tb(tb));

  idscp_cmp_env env;
  idscp_cmp_dir_progs prog;
  logic [31:0] pcs[];
  bit [7:0] all_mask;

  function automatic logic [31:0] code_of(int unsigned h);
    return h[0] ? env.lay.ext_code(h) : env.lay.itcm_code(h);
  endfunction

  task automatic new_env(string title);
    env  = new(tb, Cfg);
    prog = new(env.lay);
    pcs  = new[N];
    for (int unsigned h = 0; h < N; h++) begin
      pcs[h] = code_of(h);
      for (int unsigned i = 0; i < idscp_cmp_layout::AreaBytes; i++) begin
        env.sys.img.write8(env.lay.dtcm_data(h) + i, 8'($urandom()));
        env.sys.img.write8(env.lay.ext_data(h) + i, 8'($urandom()));
        env.sys.img.write8(env.lay.itcm_rodata() + i, 8'($urandom()));
      end
    end
    idscp_dv_pkg::idscp_report::info("phase", title);
  endtask

  task automatic go(bit [7:0] mask);
    env.finalize_image();
    env.reset_dut();
    fork
      env.run();
    join_none
    repeat (40) @(negedge clk);
    env.start_harts(mask, pcs);
  endtask

  task automatic finish_phase(bit [7:0] mask, bit events_ok = 1'b0);
    env.wait_done(mask);
    env.drain();
    env.sb.report_ipc();
    env.check_memory();
    if (!events_ok) env.check_no_events();
    env.sb.report();
    disable fork;
  endtask

  task automatic run_all();
    tb.rst_n = 1'b0;
    all_mask = 8'((1 << N) - 1);

    // ---------------------------------------------------------------- dependencies, prediction
    new_env("dependencies, mispredicts, deep calls, RVC straddling");
    for (int unsigned h = 0; h < N; h++) begin
      prog.begin_prog(h, pcs[h]);
      case (h % 4)
        0: begin
          prog.dependencies();
          prog.rvc_straddle();
          prog.deep_calls(7, 3);
        end
        1: begin
          prog.branchy(150);
          prog.dependencies();
        end
        2: begin
          prog.branchy(100);
          prog.deep_calls(6, 4);
        end
        default: begin
          prog.rvc_straddle();
          prog.dependencies();
        end
      endcase
      prog.end_prog(env.sys);
      env.sb.end_pc[h] = prog.end_pc;
    end
    go(all_mask);
    finish_phase(all_mask);

    // ---------------------------------------------------------------- traps
    new_env("misaligned traps and access faults");
    for (int unsigned h = 0; h < N && h < 2; h++) begin
      logic [31:0] el = 32'h8030_0000 + h * 32'h100;
      env.sys.add_fault(el, 32, 1'b0);
      env.sys.add_fault(el + 32'h40, 32, 1'b1);
      env.sys.add_fault(el + 32'h80, 32, 1'b0);
      env.sys.add_fault(env.lay.dtcm_data(h) + 32'h80, 4, 1'b1);
      prog.begin_prog(h, pcs[h]);
      prog.misaligned();
      prog.access_faults(el, el + 32'h40, el + 32'h80, env.lay.dtcm_data(h) + 32'h80);
      prog.end_prog(env.sys);
      env.sb.end_pc[h] = prog.end_pc;
    end
    go(8'b11);
    finish_phase(8'b11, 1'b1);
    for (int unsigned h = 0; h < 2; h++) begin
      void'(idscp_dv_pkg::idscp_report::check(
          env.sb.traps[h] == 20,
          "traps",
          $sformatf(
              "hart %0d took %0d traps, 20 expected", h + 1, env.sb.traps[h])
      ));
    end

    // ---------------------------------------------------------------- interrupts and WFI
    new_env("WFI wake and interrupts per hart");
    for (int unsigned h = 0; h < N; h++) begin
      int unsigned bitno;
      case (h % 4)
        0: bitno = 11;
        1: bitno = 7;
        2: bitno = 3;
        default: bitno = 16;
      endcase
      prog.begin_prog(h, pcs[h]);
      prog.irq_wait(bitno);
      prog.end_prog_irq(env.sys);
      env.sb.end_pc[h] = prog.end_pc;
    end
    go(all_mask);
    fork
      begin
        for (int unsigned h = 0; h < N; h++) begin
          repeat (150 + 40 * h) @(negedge clk);
          case (h % 4)
            0: env.irq[h].meip = 1'b1;
            1: env.irq[h].mtip = 1'b1;
            2: env.irq[h].msip = 1'b1;
            default: env.irq[h].local_irq[0] = 1'b1;
          endcase
        end
      end
    join_none
    finish_phase(all_mask);
    for (int unsigned h = 0; h < N; h++) begin
      void'(idscp_dv_pkg::idscp_report::check(
          env.sb.irqs[h] == 1,
          "irq",
          $sformatf(
              "hart %0d took %0d interrupts, 1 expected", h + 1, env.sb.irqs[h])
      ));
    end

    // ---------------------------------------------------------------- divider and restart
    new_env("divider contention with a restart of one hart");
    for (int unsigned h = 0; h < N; h++) begin
      prog.begin_prog(h, pcs[h]);
      prog.div_loop(40);
      prog.end_prog(env.sys);
      env.sb.end_pc[h] = prog.end_pc;
    end
    prog.begin_prog(0, env.lay.ext_code(0) + 32'h2000);
    prog.div_loop(10);
    prog.dependencies();
    prog.end_prog(env.sys);
    go(all_mask);
    repeat (300) @(negedge clk);
    env.restart_hart(0, env.lay.ext_code(0) + 32'h2000);
    env.sb.end_pc[0] = prog.end_pc;
    finish_phase(all_mask);

    // ---------------------------------------------------------------- register-file parity
    new_env("register-file parity stop and restart");
    for (int unsigned h = 0; h < N; h++) begin
      prog.begin_prog(h, pcs[h]);
      if (h == 0) prog.parity_loop();
      else prog.div_loop(30);
      prog.end_prog(env.sys);
      env.sb.end_pc[h] = prog.end_pc;
    end
    prog.begin_prog(0, env.lay.ext_code(0) + 32'h2000);
    prog.dependencies();
    prog.end_prog(env.sys);
    go(all_mask);
    repeat (200) @(negedge clk);
    tb.rf_inject[0] = 1'b1;
    @(negedge clk);
    tb.rf_inject[0] = 1'b0;
    begin
      int unsigned n0;
      repeat (100) @(negedge clk);
      n0 = env.sb.records[0];
      repeat (100) @(negedge clk);
      void'(idscp_dv_pkg::idscp_report::check(
          env.sb.records[0] == n0, "parity", "hart 1 still retires after the parity error"
      ));
      void'(idscp_dv_pkg::idscp_report::check(
          tb.rc_status[0].running === 1'b0, "parity", "hart 1 status running after the parity error"
      ));
      if (idscp_dv_pkg::idscp_report::check(
              env.err_rf_log.size() == 1,
              "parity",
              $sformatf(
                  "%0d register-file error events, 1 expected", env.err_rf_log.size())
          )) begin
        idscp_pkg::err_event_t e = env.err_rf_log[0];
        logic [31:0] exp_pc = env.sb.model[0].pc;
        void'(idscp_dv_pkg::idscp_report::check(
            e.src == idscp_pkg::ERR_SRC_CMP_RF &&
                                                e.sev == idscp_pkg::SEV_UNCORRECTED &&
                                                e.hart == 1 && e.addr == exp_pc &&
                                                e.syndrome == 16'd7,
            "parity",
            $sformatf(
                {
                  "event src %0d sev %0d hart %0d addr 0x%08h syndrome %0d,",
                  " expected hart 1 addr 0x%08h (next instruction) syndrome 7"
                },
                e.src,
                e.sev,
                e.hart,
                e.addr,
                e.syndrome,
                exp_pc)
        ));
      end
    end
    env.restart_hart(0, env.lay.ext_code(0) + 32'h2000);
    env.sb.end_pc[0] = prog.end_pc;
    finish_phase(all_mask, 1'b1);

    // ---------------------------------------------------------------- fences
    new_env("FENCE and FENCE.I");
    for (int unsigned h = 0; h < N; h++) begin
      logic [31:0] at = env.lay.ext_code(h) + 32'h3000;
      prog.patch_target(env.sys, at);
      prog.begin_prog(h, pcs[h]);
      prog.fences(at);
      prog.end_prog(env.sys);
      env.sb.end_pc[h] = prog.end_pc;
    end
    go(all_mask);
    finish_phase(all_mask);

    idscp_dv_pkg::idscp_report::final_verdict();
    $finish;
  endtask

  initial run_all();

endmodule
