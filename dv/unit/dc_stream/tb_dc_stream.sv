// tb_dc_stream: load-store unit test "stream" (see dv/unit/dc/tb_dc.sv, run_test).
module tb_dc_stream;
  tb_dc #(.TestKind("stream")) u_tb ();
endmodule
