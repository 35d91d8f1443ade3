// idscp_top_rand_test: base test of the random-program top-level tests. Runs a list of programs
// one after another, each from a reset: control-core firmware, compute program (none when the
// hart mask is 0), compute entry, hart mask, Spike comparison and AXI memory timing. Between
// runs the AXI memory is emptied and the end-of-run checks of the environment (retire streams,
// Spike log consumed, AXI writes, final external memory) are applied. After each run the DTCM
// areas of the run are read back through the AXI subordinate and compared with the model
// memory (data areas, register signatures, trap logs), which checks that every store reached
// the TCM, not only that it retired with the right data. Included by the test modules (after
// the test package is imported) with the test class that fills the run list in configure().
class idscp_top_rand_test extends idscp_top_test;

  typedef struct {
    string cc_prog;
    string cmp_prog;  // "" with hart_mask = 0
    word_t entry;
    int unsigned hart_mask;
    bit use_spike;
    int unsigned timing;  // AXI memory timing profile, see set_timing()
    word_t check_base[$];  // DTCM areas read back: base and bytes
    int unsigned check_bytes[$];
  } run_t;

  run_t runs[$];
  longint unsigned run_cycles = 2000000;  // cycle budget of one run
  int unsigned num_checked_words = 0;

  function new(string name, idscp_top_env env);
    super.new(name, env);
  endfunction

  function void add_run(string cc_prog, string cmp_prog, word_t entry, int unsigned hart_mask,
                        int unsigned timing);
    run_t r;
    r.cc_prog = cc_prog;
    r.cmp_prog = cmp_prog;
    r.entry = entry;
    r.hart_mask = hart_mask;
    r.use_spike = (cmp_prog != "");
    r.timing = timing;
    runs.push_back(r);
  endfunction

  // DTCM area of run i read back after the run (bytes: a multiple of 256).
  function void add_check(int unsigned i, word_t base, int unsigned bytes);
    runs[i].check_base.push_back(base);
    runs[i].check_bytes.push_back(bytes);
  endfunction

  // AXI memory timing profiles; every profile answers different IDs out of order.
  //   0: latency 2..40 (reads) and 1..30 (writes), 30% back-pressure on AR, AW and W, 20% idle
  //      cycles between R beats, read data of different IDs interleaved
  //   1: latency 1..4, 50% back-pressure on every request channel
  //   2: latency 20..60, no back-pressure, 40% idle cycles between R beats
  function void set_timing(int unsigned p);
    env.axi_mem.out_of_order = 1'b1;
    env.axi_mem.interleave   = (p == 0);
    case (p)
      1: begin
        env.axi_mem.ar_bp_pct  = 50;
        env.axi_mem.aw_bp_pct  = 50;
        env.axi_mem.w_bp_pct   = 50;
        env.axi_mem.rd_lat_min = 1;
        env.axi_mem.rd_lat_max = 4;
        env.axi_mem.wr_lat_min = 1;
        env.axi_mem.wr_lat_max = 4;
        env.axi_mem.r_gap_pct  = 0;
      end
      2: begin
        env.axi_mem.ar_bp_pct  = 0;
        env.axi_mem.aw_bp_pct  = 0;
        env.axi_mem.w_bp_pct   = 0;
        env.axi_mem.rd_lat_min = 20;
        env.axi_mem.rd_lat_max = 60;
        env.axi_mem.wr_lat_min = 20;
        env.axi_mem.wr_lat_max = 60;
        env.axi_mem.r_gap_pct  = 40;
      end
      default: begin
        env.axi_mem.ar_bp_pct  = 30;
        env.axi_mem.aw_bp_pct  = 30;
        env.axi_mem.w_bp_pct   = 30;
        env.axi_mem.rd_lat_min = 2;
        env.axi_mem.rd_lat_max = 40;
        env.axi_mem.wr_lat_min = 1;
        env.axi_mem.wr_lat_max = 30;
        env.axi_mem.r_gap_pct  = 20;
      end
    endcase
  endfunction

  // Selects run i for load_files() and reset_and_boot(). A run without a compute program loads
  // the firmware image in the compute image's place as well (loading it twice changes nothing).
  function void select_run(int unsigned i);
    cc_prog   = runs[i].cc_prog;
    cmp_prog  = (runs[i].cmp_prog != "") ? runs[i].cmp_prog : runs[i].cc_prog;
    cmp_entry = runs[i].entry;
    hart_mask = runs[i].hart_mask;
    use_spike = runs[i].use_spike;
    set_timing(runs[i].timing);
  endfunction

  // DTCM areas of run i through the subordinate against the model memory.
  // Not compared after a retire-stream mismatch of a started hart: the model stops there and its
  // memory no longer follows the design (the mismatch has already failed the test).
  virtual task check_areas(int unsigned i);
    int unsigned bad = 0;
    int unsigned words = 0;
    for (int unsigned h = 0; h < MaxHarts; h++) begin
      if (env.sb.model[h] != null && env.sb.diverged[h]) begin
        idscp_report::info(
            name, $sformatf(
            "run %0d: DTCM areas not compared (hart %0d differs from the model)", i, h));
        return;
      end
    end
    for (int unsigned k = 0; k < runs[i].check_base.size(); k++) begin
      word_t base = runs[i].check_base[k];
      for (int unsigned off = 0; off < runs[i].check_bytes[k]; off += 4 * 64) begin
        logic [31:0] rdata[$];
        idscp_axi_pkg::axi_resp_e rresp[$];
        env.host.read_burst(base + off, 64, idscp_axi_pkg::AXI_BURST_INCR, 3'd2, rdata, rresp);
        if (rdata.size() != 64) begin
          idscp_report::error(
              name, $sformatf(
              "run %0d: read burst at 0x%08h returned %0d beats", i, base + off, rdata.size()));
        end
        foreach (rdata[w]) begin
          word_t a = base + off + 4 * w;
          word_t exp = env.mem.read(a, 4);
          words++;
          if (rdata[w] !== exp || rresp[w] != idscp_axi_pkg::AXI_RESP_OKAY) begin
            if (bad++ < 5)
              idscp_report::error(name, $sformatf(
                                  "run %0d: DTCM word 0x%08h reads 0x%08h (resp %0d), model 0x%08h",
                                  i,
                                  a,
                                  rdata[w],
                                  rresp[w],
                                  exp
                                  ));
          end
        end
      end
    end
    if (words == 0) idscp_report::error(name, $sformatf("run %0d: no DTCM area checked", i));
    num_checked_words += words;
    idscp_report::info(name, $sformatf(
                       "run %0d: %0d DTCM words read back, %0d differ from the model", i, words, bad
                       ));
  endtask

  // Hooks around run i: after the boot release, and after every hart has finished (before the
  // verdicts and the DTCM areas are checked).
  virtual task run_started(int unsigned i);
  endtask

  virtual task run_finished(int unsigned i);
  endtask

  virtual task body();
    if (runs.size() == 0) idscp_report::fatal(name, "no run configured");
    foreach (runs[i]) begin
      idscp_report::info(name, $sformatf(
                         "run %0d: firmware %s, compute %s (harts 0x%0h, Spike %0d), timing %0d",
                         i,
                         runs[i].cc_prog,
                         (runs[i].cmp_prog != "") ? runs[i].cmp_prog : "none",
                         runs[i].hart_mask,
                         runs[i].use_spike,
                         runs[i].timing
                         ));
      if (i != 0) begin
        print_stats();
        env.final_check();
      end
      select_run(i);
      load_files();
      env.axi_mem.mem.delete();
      reset_and_boot();
      max_cycles = env.cycle() + run_cycles;
      run_started(i);
      wait_done();
      run_finished(i);
      check_results();
      check_areas(i);
    end
  endtask

  // Like the base test, without loading a default program before the first run.
  virtual task run();
    configure();
    env.run();
    body();
    print_stats();
    env.final_check();
  endtask

endclass
