// idscp_cc_upset_test: single-event upsets in the triplicated registers of the control core.
// While a random program and a CRC32 program run, the top module forces one bit of one copy of
// a randomly chosen TMR register for one cycle every few cycles. Every retire record must still
// match the reference model, the final memory image must match, and voter_count_o must equal the
// number of injections.
class idscp_cc_upset_test extends idscp_dv_pkg::idscp_test;

  idscp_cc_env env;
  int unsigned passed = 0;
  int unsigned failed = 0;

  function new(idscp_cc_env env);
    super.new("cc_upset");
    this.env = env;
  endfunction

  task run_one(idscp_cc_program g, int unsigned interval);
    bit ok;
    env.cvif.upset_enable   = 1'b0;
    env.cvif.upset_interval = interval;
    // The program starts from reset: the voter count restarts at 0.
    fork
      begin
        wait (env.cvif.rst_n === 1'b0);
        wait (env.cvif.rst_n === 1'b1);
        env.cvif.upset_count  = 0;
        env.cvif.upset_enable = 1'b1;
      end
    join_none
    env.run_program(g, 0, ok);
    env.cvif.upset_enable = 1'b0;
    repeat (4) @(negedge env.cvif.clk_i);
    idscp_dv_pkg::idscp_report::info(name, $sformatf(
                                     "%s: %0d upsets injected, voter count %0d",
                                     g.name,
                                     env.cvif.upset_count,
                                     env.cvif.voter_count
                                     ));
    if (env.cvif.upset_count == 0) begin
      idscp_dv_pkg::idscp_report::error(name, "no upset injected");
      ok = 0;
    end
    if (env.cvif.voter_count !== env.cvif.upset_count) begin
      idscp_dv_pkg::idscp_report::error(name, $sformatf(
                                        "%s: voter_count_o %0d, injections %0d",
                                        g.name,
                                        env.cvif.voter_count,
                                        env.cvif.upset_count
                                        ));
      ok = 0;
    end
    if (ok) passed++;
    else failed++;
  endtask

  virtual task run();
    idscp_cc_dir_progs dp = new(env.cfg);
    idscp_cc_prog_gen  gen = new(env.cfg);
    if (env.cvif.upset_regs == 0) begin
      idscp_dv_pkg::idscp_report::error(
          name, "the TMR register path table is empty: no register to upset");
      return;
    end
    run_one(
        gen.generate_prog(
        "upset_random", idscp_cc_dir_progs::ItcmCode, idscp_cc_dir_progs::Dtcm + 32'h400, 300, dp),
        7);
    run_one(dp.crc32(
            "upset_crc32", idscp_cc_dir_progs::ItcmCode, idscp_cc_dir_progs::Dtcm + 32'h400, 48),
            5);
  endtask

  virtual function void report();
    idscp_dv_pkg::idscp_report::info(name, $sformatf(
                                     "%0d programs passed, %0d failed", passed, failed));
  endfunction

endclass
