+incdir+dv/base
dv/unit/ic_check/tb_ic_check.sv
