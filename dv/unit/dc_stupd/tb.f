+incdir+dv/base
+incdir+dv/unit/dc
dv/unit/dc/idscp_dc_tb_pkg.sv
dv/unit/dc/tb_dc.sv
dv/unit/dc_stupd/tb_dc_stupd.sv
