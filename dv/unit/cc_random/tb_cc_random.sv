// tb_cc_random: control-core unit test "random" (see dv/unit/cc/idscp_cc_random_test.sv).
module tb_cc_random;
  tb_cc #(.TestKind("random")) u_tb ();
endmodule
