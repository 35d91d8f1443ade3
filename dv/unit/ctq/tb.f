+incdir+dv/base
+incdir+dv/ref
+incdir+dv/unit/ctq
dv/base/idscp_dv_pkg.sv
dv/ref/idscp_ref_pkg.sv
dv/unit/ctq/idscp_ctq_if.sv
dv/unit/ctq/idscp_ctq_tb_pkg.sv
dv/unit/ctq/tb_ctq.sv
