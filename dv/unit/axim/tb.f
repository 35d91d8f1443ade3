+incdir+dv/base
dv/unit/axim/tb_axim.sv
