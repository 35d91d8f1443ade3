// tb_cc_directed: control-core unit test "directed" (see dv/unit/cc/idscp_cc_directed_test.sv).
module tb_cc_directed;
  tb_cc #(.TestKind("directed")) u_tb ();
endmodule
