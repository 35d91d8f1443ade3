// idscp_top_crc_ext_test: hart 1 computes CRC32 from cacheable external memory: code through the
// I-cache, table and buffer built by stores (store buffer, AXI writes) and read back through the
// D-cache, with random AXI latency, back-pressure on every request channel, responses of
// different IDs out of order and interleaved read data. Retire streams against the reference
// model and Spike; AXI traffic against the specification; final external memory against the
// model.
class idscp_top_crc_ext_test extends idscp_top_test;

  function new(string name, idscp_top_env env);
    super.new(name, env);
  endfunction

  virtual function void configure();
    cc_prog = "cc_boot_ext";
    cmp_prog = "crc_ext";
    cmp_entry = CmpEntryExt;
    hart_mask = 32'h2;
    max_cycles = 1500000;
    env.axi_mem.ar_bp_pct = 30;
    env.axi_mem.aw_bp_pct = 30;
    env.axi_mem.w_bp_pct = 30;
    env.axi_mem.rd_lat_min = 2;
    env.axi_mem.rd_lat_max = 40;
    env.axi_mem.wr_lat_min = 1;
    env.axi_mem.wr_lat_max = 30;
    env.axi_mem.r_gap_pct = 20;
    env.axi_mem.out_of_order = 1'b1;
    env.axi_mem.interleave = 1'b1;
  endfunction

endclass
