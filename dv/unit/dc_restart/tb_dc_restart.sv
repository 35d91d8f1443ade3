// tb_dc_restart: load-store unit test "restart" (see dv/unit/dc/tb_dc.sv, run_test).
module tb_dc_restart;
  tb_dc #(.TestKind("restart")) u_tb ();
endmodule
