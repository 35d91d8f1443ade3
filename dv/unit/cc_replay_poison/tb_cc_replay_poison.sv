// tb_cc_replay_poison: control-core unit test "replay_poison" (see
// dv/unit/cc/idscp_cc_replay_poison_test.sv). Server-main only: the programs run from ITCM offset
// 0x2000 (Spike's debug module and boot ROM occupy 0x0..0x1FFF), past the bring-up ITCM.
module tb_cc_replay_poison;
  tb_cc #(.TestKind("replay_poison")) u_tb ();
endmodule
