+incdir+dv/base
dv/unit/tcm/tb_tcm.sv
