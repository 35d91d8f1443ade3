+incdir+dv/base
+incdir+dv/ref
+incdir+dv/agents
+incdir+dv/top
+incdir+dv/unit
+incdir+dv/seu
+incdir+build/seu
dv/base/idscp_dv_pkg.sv
dv/ref/idscp_ref_pkg.sv
dv/top/idscp_tb_sys_if.sv
dv/top/idscp_tb_axim_if.sv
dv/top/idscp_tb_axis_if.sv
dv/top/idscp_tb_apb_if.sv
dv/top/idscp_tb_irq_if.sv
dv/top/idscp_tb_retire_if.sv
dv/agents/idscp_agents_pkg.sv
dv/top/idscp_top_tb_pkg.sv
dv/top/tb_top.sv
dv/seu/idscp_seu_fork.cpp
dv/seu/idscp_seu_pkg.sv
dv/seu/idscp_seu_injector.sv
dv/seu/idscp_seu_backdoor.sv
dv/seu/tb_seu_tests.sv
