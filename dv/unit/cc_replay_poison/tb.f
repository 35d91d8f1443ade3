+incdir+dv/base
+incdir+dv/ref
+incdir+dv/unit/cc
dv/base/idscp_dv_pkg.sv
dv/ref/idscp_ref_pkg.sv
dv/unit/cc/idscp_cc_tcm_if.sv
dv/unit/cc/idscp_cc_mem_if.sv
dv/unit/cc/idscp_cc_rb_if.sv
dv/unit/cc/idscp_cc_ctrl_if.sv
dv/unit/cc/idscp_cc_tb_pkg.sv
dv/unit/cc/tb_cc.sv
dv/unit/cc_replay_poison/tb_cc_replay_poison.sv
