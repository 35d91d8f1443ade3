+incdir+dv/base
+incdir+dv/ref
dv/base/idscp_dv_pkg.sv
dv/ref/idscp_ref_pkg.sv
dv/unit/ref_iss/tb_ref_iss.sv
