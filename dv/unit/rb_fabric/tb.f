+incdir+dv/base
dv/unit/rb_fabric/tb_rb_fabric.sv
