// tb_cc_replay_random: control-core unit test "replay_random" (see
// dv/unit/cc/idscp_cc_replay_random_test.sv). Server-main only: the programs run from ITCM offset
// 0x2000 (Spike's debug module and boot ROM occupy 0x0..0x1FFF), past the bring-up ITCM.
module tb_cc_replay_random;
  tb_cc #(.TestKind("replay_random")) u_tb ();
endmodule
