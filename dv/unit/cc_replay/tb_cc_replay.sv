// tb_cc_replay: control-core unit test "replay" (see dv/unit/cc/idscp_cc_replay_test.sv).
module tb_cc_replay;
  tb_cc #(.TestKind("replay")) u_tb ();
endmodule
