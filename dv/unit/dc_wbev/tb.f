+incdir+dv/base
rtl/dcache/idscp_dc_wbev.sv
dv/unit/dc_wbev/tb_dc_wbev.sv
