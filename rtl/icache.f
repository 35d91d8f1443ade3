+incdir+rtl/common
rtl/icache/idscp_ic_pkg.sv
rtl/icache/idscp_ic_check.sv
rtl/icache/idscp_ic_refill.sv
rtl/icache/idscp_ic_top.sv
