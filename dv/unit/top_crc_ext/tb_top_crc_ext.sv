// tb_top_crc_ext: hart 1 computes CRC32 from cacheable external memory: code through the
// I-cache, table and buffer built by stores (store buffer, AXI writes) and read back through the
// D-cache, with random AXI latency, back-pressure on every request channel, responses of
// different IDs out of order and interleaved read data. Retire streams against the reference
// model and Spike; AXI traffic against the specification; final external memory against the
// model.
module tb_top_crc_ext;

  import idscp_dv_pkg::*;
  import idscp_agents_pkg::*;
  import idscp_top_tb_pkg::*;

  `include "idscp_top_crc_ext_test.sv"

tb_top u_tb ();

  initial begin
    idscp_top_crc_ext_test test;
    wait (g_env != null);
    test = new("top_crc_ext", g_env);
    test.run();
    test.finish();
    $finish;
  end

endmodule
