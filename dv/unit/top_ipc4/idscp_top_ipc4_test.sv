// idscp_top_ipc4_test: four compute harts (1..4) run independent CRC32 loops from cache at once:
// code through the I-cache from cacheable external memory, each hart with its own table, buffer and
// stack, table and buffer read through the D-cache. Each hart marks the start of each of its eight
// passes; the first two warm the caches. The steady-state window runs from the last hart's start of
// pass 2 to the first hart's end of its last pass (all four in the loop throughout); the figure is
// all instructions the four harts retire in it divided by its cycles. Prints "IPC 4-hart <value>"
// and fails below the customer's target of 0.85 (main configuration). Every hart's retire stream is
// compared with the reference model and with Spike (one run of four harts, ids 1..4; up to each
// hart's exit store), each hart's buffer CRC with an independent computation. AXI reads 20 cycles,
// writes 4. A second run, booted from reset, measures the same loops with tables and buffers in
// the DTCM (crc_ipc4_dtcm) and prints "IPC 4-hart DTCM <value>" (no target).
class idscp_top_ipc4_test extends idscp_top_test;

  localparam int WindowStart = 2;  // marker value at the start of pass 2
  localparam int WindowEnd = 8;  // marker value after the last pass
  localparam real Target = 0.85;
  localparam int unsigned MinWindow = 4000;  // cycles; a shorter window is not steady state
  // Buffer of hart h in crc_mt.c (BUF_BYTES, CRC_MT_SEED, CRC_MT_SEED_STEP).
  localparam int unsigned BufBytes = 256;
  localparam word_t Seed = 32'h1234_5678;
  localparam word_t SeedStep = 32'h9E37_79B9;
  localparam word_t Crc32Poly = 32'hEDB8_8320;

  function new(string name, idscp_top_env env);
    super.new(name, env);
  endfunction

  virtual function void configure();
    cc_prog = "cc_boot_ext4";
    cmp_prog = "crc_ipc4";
    cmp_entry = CmpEntryExt;
    hart_mask = 32'h1E;
    max_cycles = 1500000;
    env.axi_mem.rd_lat_min = 20;
    env.axi_mem.rd_lat_max = 20;
    env.axi_mem.wr_lat_min = 4;
    env.axi_mem.wr_lat_max = 4;
  endfunction

  // CRC32 (reflected, bitwise) of hart h's buffer, generated as the program does.
  static function word_t ref_crc(int unsigned h);
    word_t seed = Seed + word_t'(h) * SeedStep;
    word_t crc = 32'hFFFF_FFFF;
    for (int unsigned i = 0; i < BufBytes; i++) begin
      seed = seed * 32'd1664525 + 32'd1013904223;
      crc  = crc ^ {24'h0, seed[31:24]};
      for (int k = 0; k < 8; k++) crc = (crc >> 1) ^ (crc[0] ? Crc32Poly : 32'h0);
    end
    return ~crc;
  endfunction

  task check_aux();
    idscp_axi_pkg::axi_resp_e resp;
    word_t v;
    for (int unsigned h = 1; h < MaxHarts; h++) begin
      if (!hart_mask[h]) continue;
      env.host.read32(AuxBase + 4 * h, v, resp);
      void'(idscp_report::check(
          resp == idscp_axi_pkg::AXI_RESP_OKAY && v == ref_crc(
              h
          ),
          name,
          $sformatf(
              "hart %0d buffer CRC32 0x%08h (%0d), expected 0x%08h", h, v, resp, ref_crc(h))
      ));
    end
  endtask

  // Window: from the last hart's start of pass WindowStart to the first hart's end of its last
  // pass, so that all four harts run the loop throughout. Instructions: all compute harts'
  // retired records in the window (the sum is taken at the two marker records).
  task measure(string label, output real ipc);
    longint unsigned t0 = 0;
    longint unsigned t1 = '1;
    longint unsigned n0 = 0;
    longint unsigned n1 = 0;
    ipc = 0.0;
    for (int unsigned h = 1; h < MaxHarts; h++) begin
      bit seen;
      if (!hart_mask[h]) continue;
      seen = env.sb.mark_cycle[h].exists(WindowStart);
      seen &= env.sb.mark_cycle[h].exists(WindowEnd);
      if (!seen) begin
        idscp_report::error(name, $sformatf("measurement markers of hart %0d not seen", h));
        return;
      end
      if (env.sb.mark_cycle[h][WindowStart] > t0) begin
        t0 = env.sb.mark_cycle[h][WindowStart];
        n0 = env.sb.mark_total[h][WindowStart];
      end
      if (env.sb.mark_cycle[h][WindowEnd] < t1) begin
        t1 = env.sb.mark_cycle[h][WindowEnd];
        n1 = env.sb.mark_total[h][WindowEnd];
      end
    end
    if (t1 < t0 + MinWindow) begin
      string msg = $sformatf("steady-state window too short: cycles %0d..%0d", t0, t1);
      idscp_report::error(name, msg);
      return;
    end
    ipc = real'(n1 - n0) / real'(t1 - t0);
    $display("IPC%s window: %0d instructions of harts 1-4 in %0d cycles (%0d..%0d)", label,
             n1 - n0, t1 - t0, t0, t1);
    $display("IPC 4-hart%s %0.3f", label, ipc);
  endtask

  virtual task body();
    real ipc;
    real ipc_dtcm;
    super.body();
    check_aux();
    measure("", ipc);
    void'(idscp_report::check(
        ipc >= Target, name, $sformatf("IPC 4-hart %0.3f below the target %0.2f", ipc, Target)
    ));
    print_stats();
    env.sb.final_check();
    env.axi_sb.final_check();
    cmp_prog = "crc_ipc4_dtcm";
    load_files();
    reset_and_boot();
    wait_done();
    check_results();
    check_aux();
    measure(" DTCM", ipc_dtcm);
    $display("IPC 4-hart %0.3f (cache), %0.3f (DTCM)", ipc, ipc_dtcm);
  endtask

endclass
