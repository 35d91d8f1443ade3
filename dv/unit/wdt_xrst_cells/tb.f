+incdir+dv/base
dv/unit/wdt_xrst_cells/tb_wdt_xrst_cells.sv
