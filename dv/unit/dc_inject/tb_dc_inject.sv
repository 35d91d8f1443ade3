// tb_dc_inject: load-store unit test "inject" (see dv/unit/dc/tb_dc.sv, run_test).
module tb_dc_inject;
  tb_dc #(.TestKind("inject")) u_tb ();
endmodule
