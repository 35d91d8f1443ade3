// idscp_top_test: base test of the top-level tests.
// Flow: read the program images (control-core firmware and compute program) and the compute
// program's Spike log (the records of each started hart); reset the complex; load the model
// memory, the AXI memory (external bytes) and, through the AXI subordinate, the TCMs (INCR
// bursts); start the models (hart 0 at the boot address, each started compute hart at the
// compute entry, each with its Spike records); release the control core (BOOT_CTRL.release);
// wait for the control core's verdict and every started hart's tohost or exit-word write
// (cycle watchdog); let stores drain; check verdicts and the mailbox through the
// subordinate; print cycles, retired instructions and IPC; run the end-of-test checks.
// Tests set the knobs in configure() and may replace body().
class idscp_top_test extends idscp_test;

  idscp_top_env env;

  // Knobs.
  string cc_prog = "cc_boot_tcm";
  string cmp_prog = "crc_tcm";
  word_t cmp_entry = CmpEntryTcm;
  int unsigned hart_mask = 32'h2;  // bit h: compute hart h started by the firmware
  bit use_spike = 1'b1;
  longint unsigned max_cycles = 600000;
  int unsigned drain_cycles = 300;
  // Error ranges applied to the AXI memory and the model (internal = AXI addresses here).
  axi_err_range_t err_ranges[$];

  idscp_top_image cc_img;
  idscp_top_image cmp_img;
  idscp_spike_log spike_log;  // hart 1's records
  idscp_spike_log spike_logs[MaxHarts];  // per started hart (spike_logs[1] = spike_log)
  longint unsigned release_cycle;

  function new(string name, idscp_top_env env);
    super.new(name);
    this.env = env;
  endfunction

  virtual function void configure();
  endfunction

  // ------------------------------------------------------------------------------ steps
  function void add_error(word_t base, word_t size, axi_err_kind_e kind);
    axi_err_range_t e;
    e.base = {8'h00, base};
    e.size = {8'h00, size};
    e.kind = kind;
    e.on_read = 1'b1;
    e.on_write = 1'b0;
    err_ranges.push_back(e);
  endfunction

  // Spike log of a compute program in this configuration. With the bit-manipulation extensions
  // (zb_ext) it is <name>.zb.spike.log, which the program build writes with them in Spike's ISA
  // string beside the plain <name>.spike.log of a program of kind CMP; a program with only
  // <name>.spike.log has just one log, made for its configuration.
  function string spike_log_path(string prog);
    string plain = {"build/sw/", prog, ".spike.log"};
    string zb = {"build/sw/", prog, ".zb.spike.log"};
    int fd;
    if (!env.cfg.zb_ext) return plain;
    fd = $fopen(zb, "r");
    if (fd == 0) return plain;
    $fclose(fd);
    return zb;
  endfunction

  task load_files();
    cc_img  = new({"build/sw/", cc_prog, ".hex"});
    cmp_img = new({"build/sw/", cmp_prog, ".hex"});
    if (!cc_img.load() || !cmp_img.load()) idscp_report::fatal(name, "program images missing");
    foreach (spike_logs[h]) spike_logs[h] = null;
    spike_log = null;
    if (use_spike) begin
      for (int unsigned h = 1; h < MaxHarts; h++) begin
        if (!hart_mask[h]) continue;
        spike_logs[h] = new(spike_log_path(cmp_prog), h);
        if (!spike_logs[h].load())
          idscp_report::fatal(name, "Spike commit log missing or unreadable");
      end
      spike_log = spike_logs[1];
    end
  endtask

  // Model memory, AXI memory and scoreboards for a fresh run (after a reset).
  function void prepare_models();
    env.mem.clear();
    env.axi_mem.err_ranges.delete();
    foreach (err_ranges[i]) begin
      env.mem.add_error(err_ranges[i].base[31:0], err_ranges[i].size[31:0], 1'b0, 1'b1, 1'b0);
      env.axi_mem.err_ranges.push_back(err_ranges[i]);
    end
    foreach (cc_img.bytes[a]) env.mem.write8(a, cc_img.bytes[a]);
    foreach (cmp_img.bytes[a]) env.mem.write8(a, cmp_img.bytes[a]);
    foreach (cmp_img.bytes[a]) begin
      if (idscp_pkg::decode_region(a) == idscp_pkg::REGION_EXTERNAL)
        env.axi_mem.write_byte({8'h00, a}, cmp_img.bytes[a]);
    end
    env.axi_sb.clear();  // first: it ends the run's pairing with the retire scoreboard's lists
    env.sb.clear();
    env.sb.start_hart(0, BootAddr);
    for (int unsigned h = 1; h < MaxHarts; h++) begin
      if (hart_mask[h]) env.sb.start_hart(h, cmp_entry, spike_logs[h]);
    end
    env.sb.init_mailbox();
    // Segment attributes the firmware programs (cc_boot.c): 8 cacheable, 9 device.
    foreach (env.axi_sb.seg_device[i]) begin
      env.axi_sb.seg_device[i] = (i != 8);
      env.axi_sb.seg_cacheable[i] = (i == 8);
    end
  endfunction

  task load_tcm(idscp_top_image img);
    word_t starts[$];
    int unsigned lens[$];
    word_t words[$];
    int unsigned k = 0;
    img.word_runs(idscp_pkg::ItcmBase, idscp_pkg::ItcmBase + env.cfg.itcm_bytes, starts, lens,
                  words);
    load_runs(starts, lens, words);
    img.word_runs(idscp_pkg::DtcmBase, idscp_pkg::DtcmBase + env.cfg.dtcm_bytes, starts, lens,
                  words);
    load_runs(starts, lens, words);
  endtask

  protected task load_runs(word_t starts[$], int unsigned lens[$], word_t words[$]);
    int unsigned k = 0;
    foreach (starts[i]) begin
      word_t run[$];
      for (int unsigned j = 0; j < lens[i]; j++) run.push_back(words[k+j]);
      k += lens[i];
      env.host.load_words(starts[i], run);
    end
  endtask

  task reset_and_boot();
    env.sys.boot_addr = BootAddr;
    env.sys.boot_hold = 1'b1;
    env.sys.test_en   = 1'b0;
    env.reset_dut(20);
    prepare_models();
    env.wait_cycles(5);
    load_tcm(cc_img);
    load_tcm(cmp_img);
    before_release();
    env.host.release_boot();
    release_cycle = env.cycle();
    idscp_report::info(name, $sformatf("boot release at cycle %0d", release_cycle));
  endtask

  // Hook between image loading and the release.
  virtual task before_release();
  endtask

  function bit all_done();
    if (!env.sb.cc_status_seen) return 1'b0;
    for (int unsigned h = 1; h < MaxHarts; h++)
    if (hart_mask[h] && !env.sb.tohost_seen[h]) return 1'b0;
    return 1'b1;
  endfunction

  task wait_done();
    while (!all_done()) begin
      env.wait_cycles(1);
      if (env.cycle() > max_cycles) begin
        idscp_report::fatal(name, $sformatf(
                            {
                              "watchdog: not finished after %0d cycles ",
                              "(control-core verdict %0d, hart 1 tohost %0d, ",
                              "hart 1 at pc 0x%08h after %0d records)"
                            },
                            max_cycles,
                            env.sb.cc_status_seen,
                            env.sb.tohost_seen[1],
                            env.sb.last_rec[1].pc,
                            env.sb.retired[1]
                            ));
      end
    end
    env.wait_cycles(drain_cycles);
  endtask

  task check_results();
    idscp_axi_pkg::axi_resp_e resp;
    word_t v;
    void'(idscp_report::check(
        env.sb.cc_status_value == 32'h1,
        name,
        $sformatf(
            "control-core verdict 0x%0h (1 = pass; (code << 1) | 1 otherwise)",
            env.sb.cc_status_value)
    ));
    for (int unsigned h = 1; h < MaxHarts; h++) begin
      if (!hart_mask[h]) continue;
      void'(idscp_report::check(
          env.sb.tohost_value[h] == 32'h1,
          name,
          $sformatf(
              "hart %0d tohost 0x%0h (1 = pass)", h, env.sb.tohost_value[h])
      ));
      env.host.read32(MboxResult + 4 * h, v, resp);
      void'(idscp_report::check(
          resp == idscp_axi_pkg::AXI_RESP_OKAY && v == expected_result(
              h
          ),
          name,
          $sformatf(
              "hart %0d result word 0x%08h (%0d), expected 0x%08h", h, v, resp, expected_result(h))
      ));
      env.host.read32(MboxDone + 4 * h, v, resp);
      void'(idscp_report::check(
          v == DoneMagic, name, $sformatf("hart %0d done word 0x%08h", h, v)
      ));
    end
  endtask

  virtual function word_t expected_result(int unsigned h);
    return Crc32Check;
  endfunction

  function void print_stats();
    longint unsigned end_cycle = 0;
    int unsigned total = 0;
    for (int unsigned h = 0; h < MaxHarts; h++) begin
      if (env.sb.model[h] == null) continue;
      total += env.sb.retired[h];
      if (env.sb.last_cycle[h] > end_cycle) end_cycle = env.sb.last_cycle[h];
      if (env.sb.retired[h] != 0 && env.sb.last_cycle[h] > env.sb.first_cycle[h]) begin
        $display(
            "hart %0d: cycles %0d retired %0d IPC %0.3f", h,
            env.sb.last_cycle[h] - env.sb.first_cycle[h] + 1, env.sb.retired[h],
            real'(env.sb.retired[h]) / real'(env.sb.last_cycle[h] - env.sb.first_cycle[h] + 1));
      end
    end
    $display("cycles %0d retired %0d IPC %0.3f (from the boot release to the last retire)",
             end_cycle - release_cycle, total, real'(total) / real'(end_cycle - release_cycle + 1));
  endfunction

  virtual task body();
    reset_and_boot();
    wait_done();
    check_results();
  endtask

  virtual task run();
    configure();
    load_files();
    env.run();
    body();
    print_stats();
    env.final_check();
  endtask

  virtual function void report();
    env.report();
  endfunction

endclass
