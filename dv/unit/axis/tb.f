+incdir+dv/base
dv/unit/axis/tb_axis.sv
