// idscp_top_reset_test: reset in the middle of traffic. The complex boots and hart 1 runs CRC32
// from external memory with random AXI timing; while AXI transactions are outstanding, both resets
// are asserted asynchronously. After the release the SoC reloads the TCMs and boots again; the
// second run must complete and check exactly like a clean boot (model, Spike, AXI).
class idscp_top_reset_test extends idscp_top_test;

  localparam int unsigned ResetAfter = 3000;  // hart 1 records before the reset is armed

  function new(string name, idscp_top_env env);
    super.new(name, env);
  endfunction

  virtual function void configure();
    cc_prog = "cc_boot_ext";
    cmp_prog = "crc_ext";
    cmp_entry = CmpEntryExt;
    hart_mask = 32'h2;
    max_cycles = 1500000;
    env.axi_mem.ar_bp_pct = 20;
    env.axi_mem.aw_bp_pct = 20;
    env.axi_mem.w_bp_pct = 20;
    env.axi_mem.rd_lat_min = 4;
    env.axi_mem.rd_lat_max = 30;
    env.axi_mem.wr_lat_min = 2;
    env.axi_mem.wr_lat_max = 20;
    env.axi_mem.out_of_order = 1'b1;
  endfunction

  virtual task body();
    longint unsigned waited = 0;
    reset_and_boot();
    while (!(env.sb.retired[1] > ResetAfter && env.axi_mem.outstanding() > 0)) begin
      env.wait_cycles(1);
      if (++waited > max_cycles) idscp_report::fatal(name, "no AXI traffic to reset under");
    end
    idscp_report::info(name, $sformatf(
                       "reset at cycle %0d: hart 1 retired %0d, %0d AXI transactions outstanding",
                       env.cycle(),
                       env.sb.retired[1],
                       env.axi_mem.outstanding()
                       ));
    reset_and_boot();
    wait_done();
    check_results();
  endtask

endclass
