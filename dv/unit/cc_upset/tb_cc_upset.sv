// tb_cc_upset: control-core unit test "upset" (see dv/unit/cc/idscp_cc_upset_test.sv).
module tb_cc_upset;
  tb_cc #(.TestKind("upset")) u_tb ();
endmodule
