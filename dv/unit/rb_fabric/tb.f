+incdir+dv/base
+incdir+dv/unit/rb_fabric
dv/unit/rb_fabric/tb_rb_fabric.sv
