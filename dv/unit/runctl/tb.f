+incdir+dv/base
dv/unit/runctl/tb_runctl.sv
