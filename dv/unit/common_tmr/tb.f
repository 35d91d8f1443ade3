+incdir+dv/base
dv/unit/common_tmr/tb_common_tmr.sv
