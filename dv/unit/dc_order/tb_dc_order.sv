// tb_dc_order: load-store unit test "order" (see dv/unit/dc/tb_dc.sv, run_test).
module tb_dc_order;
  tb_dc #(.TestKind("order")) u_tb ();
endmodule
