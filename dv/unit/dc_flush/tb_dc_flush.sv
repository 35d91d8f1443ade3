// tb_dc_flush: load-store unit test "flush" (see dv/unit/dc/tb_dc.sv, run_test).
module tb_dc_flush;
  tb_dc #(.TestKind("flush")) u_tb ();
endmodule
