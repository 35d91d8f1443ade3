+incdir+dv/base
+incdir+dv/ref
+incdir+dv/unit/intc
dv/unit/intc/idscp_intc_tb_pkg.sv
dv/unit/intc/tb_intc.sv
