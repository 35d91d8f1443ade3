+incdir+dv/base
dv/unit/rb_status/tb_rb_status.sv
