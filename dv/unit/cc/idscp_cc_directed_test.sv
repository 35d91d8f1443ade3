// idscp_cc_directed_test: runs every directed program of idscp_cc_dir_progs in one simulation,
// first with ideal responders, then again with random back-pressure and latency.
// Plusarg +cc_prog=<name> runs only the program of that name.
class idscp_cc_directed_test extends idscp_dv_pkg::idscp_test;

  idscp_cc_env env;
  int unsigned passed = 0;
  int unsigned failed = 0;

  function new(idscp_cc_env env);
    super.new("cc_directed");
    this.env = env;
  endfunction

  virtual task run();
    idscp_cc_dir_progs dp = new(env.cfg);
    idscp_cc_program q[$];
    string only = "";
    bit ok;
    void'($value$plusargs("cc_prog=%s", only));
    for (int pass = 0; pass < 2; pass++) begin
      q.delete();
      dp.all(q);
      foreach (q[i]) begin
        if (only != "" && q[i].name != only) continue;
        if (pass == 1) begin
          q[i].knobs.set_random_traffic();
          q[i].name = {q[i].name, "_bp"};
        end
        env.run_program(q[i], 0, ok);
        if (ok) passed++;
        else failed++;
      end
    end
  endtask

  virtual function void report();
    idscp_dv_pkg::idscp_report::info(name, $sformatf(
                                     "%0d programs passed, %0d failed", passed, failed));
  endfunction

endclass
