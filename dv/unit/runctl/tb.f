+incdir+dv/base
+incdir+dv/unit/runctl
dv/unit/runctl/tb_runctl.sv
