+incdir+dv/base
+incdir+dv/unit/rb_status
dv/unit/rb_status/tb_rb_status.sv
