rtl/top/idscp_tcm_port_mux.sv
rtl/top/idscp_cmp_fetch.sv
rtl/top/idscp_cmp_core.sv
rtl/top/idscp_periph.sv
rtl/top/idscp_top.sv
rtl/top/idscp_top_bringup_min.sv
