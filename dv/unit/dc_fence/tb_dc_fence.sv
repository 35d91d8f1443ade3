// tb_dc_fence: load-store unit test "fence" (see dv/unit/dc/tb_dc.sv, run_test).
module tb_dc_fence;
  tb_dc #(.TestKind("fence")) u_tb ();
endmodule
