+incdir+dv/base
dv/unit/wdt_xrst/tb_wdt_xrst.sv
