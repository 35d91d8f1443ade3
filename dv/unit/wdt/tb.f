+incdir+dv/base
+incdir+dv/unit/wdt
dv/unit/wdt/idscp_wdt_tb_pkg.sv
dv/unit/wdt/tb_wdt.sv
