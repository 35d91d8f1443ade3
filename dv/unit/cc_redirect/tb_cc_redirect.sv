// tb_cc_redirect: control-core unit test "redirect" (see dv/unit/cc/idscp_cc_redirect_test.sv).
module tb_cc_redirect;
  tb_cc #(.TestKind("redirect")) u_tb ();
endmodule
