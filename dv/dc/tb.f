+incdir+dv/base
+incdir+dv/dc
+incdir+dv/unit
dv/dc/idscp_dc_tb_pkg.sv
dv/dc/tb_dc_tests.sv
