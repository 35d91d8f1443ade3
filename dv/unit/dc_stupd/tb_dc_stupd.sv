// tb_dc_stupd: load-store unit test "stupd" (see dv/unit/dc/tb_dc.sv, run_test).
module tb_dc_stupd;
  tb_dc #(.TestKind("stupd")) u_tb ();
endmodule
