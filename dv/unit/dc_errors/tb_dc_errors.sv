// tb_dc_errors: load-store unit test "errors" (see dv/unit/dc/tb_dc.sv, run_test).
module tb_dc_errors;
  tb_dc #(.TestKind("errors")) u_tb ();
endmodule
