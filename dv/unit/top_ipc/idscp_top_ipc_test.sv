// idscp_top_ipc_test: one compute hart alone on the CRC32 loop from cache (code in the I-cache,
// table and buffer in the D-cache, other harts held). The hart marks the start of each of its
// eight passes; the first two passes warm the caches and the steady-state window runs from the
// start of pass 2 to the end of the last pass. Prints "IPC 1-hart <value>" and fails below the
// customer's target of 0.55 (main configuration). A second run, booted from reset, measures the
// same loop with table and buffer in the DTCM (crc_ipc_dtcm) and prints "IPC 1-hart DTCM <value>"
// (no target).
class idscp_top_ipc_test extends idscp_top_test;

  localparam int WindowStart = 2;  // marker value at the start of the window (pass 2)
  localparam int WindowEnd = 8;  // marker value after the last pass
  localparam real Target = 0.55;

  function new(string name, idscp_top_env env);
    super.new(name, env);
  endfunction

  virtual function void configure();
    cc_prog = "cc_boot_ext";
    cmp_prog = "crc_ipc";
    cmp_entry = CmpEntryExt;
    hart_mask = 32'h2;
    max_cycles = 1500000;
    env.axi_mem.rd_lat_min = 20;
    env.axi_mem.rd_lat_max = 20;
    env.axi_mem.wr_lat_min = 4;
    env.axi_mem.wr_lat_max = 4;
  endfunction

  // IPC of hart 1 over the window; 0 when its markers are missing.
  function real measure(string label);
    longint unsigned cycles;
    int unsigned insns;
    real ipc;
    if (!env.sb.mark_cycle[1].exists(WindowStart) || !env.sb.mark_cycle[1].exists(WindowEnd)) begin
      idscp_report::error(name, "measurement markers of hart 1 not seen");
      return 0.0;
    end
    cycles = env.sb.mark_cycle[1][WindowEnd] - env.sb.mark_cycle[1][WindowStart];
    insns = env.sb.mark_retired[1][WindowEnd] - env.sb.mark_retired[1][WindowStart];
    ipc = real'(insns) / real'(cycles);
    $display("IPC%s window: %0d instructions in %0d cycles (passes %0d..%0d of hart 1)", label,
             insns, cycles, WindowStart, WindowEnd - 1);
    $display("IPC 1-hart%s %0.3f", label, ipc);
    return ipc;
  endfunction

  virtual task body();
    real ipc;
    real ipc_dtcm;
    super.body();
    ipc = measure("");
    void'(idscp_report::check(
        ipc >= Target, name, $sformatf("IPC 1-hart %0.3f below the target %0.2f", ipc, Target)
    ));
    print_stats();
    env.sb.final_check();
    env.axi_sb.final_check();
    cmp_prog = "crc_ipc_dtcm";
    load_files();
    reset_and_boot();
    wait_done();
    check_results();
    ipc_dtcm = measure(" DTCM");
    $display("IPC 1-hart %0.3f (cache), %0.3f (DTCM)", ipc, ipc_dtcm);
  endtask

endclass
