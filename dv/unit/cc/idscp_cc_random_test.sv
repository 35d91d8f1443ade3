// idscp_cc_random_test: constrained-random programs from idscp_cc_prog_gen, run from the ITCM
// and from external memory with data in the DTCM, external memory and the ITCM, with random
// back-pressure and latency; random interrupts on some; one program is reset in the middle of
// its execution and then rerun cleanly from reset. Plusarg +cc_random_n=<count>.
class idscp_cc_random_test extends idscp_dv_pkg::idscp_test;

  idscp_cc_env env;
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned num_programs = 12;

  function new(idscp_cc_env env);
    super.new("cc_random");
    this.env = env;
  endfunction

  virtual task run();
    idscp_cc_dir_progs dp = new(env.cfg);
    idscp_cc_prog_gen gen = new(env.cfg);
    logic [31:0] codes[2] = '{idscp_cc_dir_progs::ItcmCode, idscp_cc_dir_progs::ExtCode};
    // ITCM data sits in the last kilobyte of the configured ITCM, clear of the code at ItcmCode.
    logic [31:0] datas[3] = '{
        idscp_cc_dir_progs::Dtcm + 32'h400,
        idscp_cc_dir_progs::ExtData,
        env.cfg.itcm_bytes - 32'h400
    };
    bit ok;
    void'($value$plusargs("cc_random_n=%d", num_programs));
    for (int unsigned i = 0; i < num_programs; i++) begin
      idscp_cc_program g;
      logic [31:0] code = codes[i%2];
      logic [31:0] data = datas[(i/2)%3];
      g = gen.generate_prog($sformatf("random%0d", i), code, data, 300, dp, i % 3 == 2);
      if (i % 4 != 0) g.knobs.set_random_traffic();
      if (i % 3 == 2) begin
        // Interrupts enabled in the prologue; the handler uses only x11..x15.
        g.rand_irq_mask   = 32'h0001_0880;
        g.rand_irq_period = 150;
      end
      if (i == 1) begin
        env.run_program(g, 400, ok);
        g.name = {g.name, "_rerun"};
      end
      env.run_program(g, 0, ok);
      if (ok) passed++;
      else failed++;
    end
  endtask

  virtual function void report();
    idscp_dv_pkg::idscp_report::info(name, $sformatf(
                                     "%0d programs passed, %0d failed", passed, failed));
  endfunction

endclass
