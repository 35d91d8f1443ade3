+incdir+rtl/common
rtl/wdt/idscp_wdt_pkg.sv
rtl/wdt/idscp_wdt_rst.sv
rtl/wdt/idscp_wdt_aon.sv
rtl/wdt/idscp_wdt_core.sv
rtl/wdt/idscp_wdt_top.sv
