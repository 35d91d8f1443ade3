rtl/debug/idscp_dm_pkg.sv
rtl/debug/idscp_dm_hart.sv
rtl/debug/idscp_dm_sba.sv
rtl/debug/idscp_dm_top.sv
