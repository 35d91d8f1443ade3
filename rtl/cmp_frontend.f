+incdir+rtl/common
rtl/cmp_frontend/idscp_fe_pkg.sv
rtl/cmp_frontend/idscp_fe_btb.sv
rtl/cmp_frontend/idscp_fe_gshare.sv
rtl/cmp_frontend/idscp_fe_ras.sv
rtl/cmp_frontend/idscp_fe_fetch_buf.sv
rtl/cmp_frontend/idscp_fe_itcm_fetch.sv
rtl/cmp_frontend/idscp_fe_top.sv
