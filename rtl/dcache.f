+incdir+rtl/common
rtl/dcache/idscp_dc_pkg.sv
rtl/dcache/idscp_dc_decode.sv
rtl/dcache/idscp_dc_rd_sel.sv
rtl/dcache/idscp_dc_array.sv
rtl/dcache/idscp_dc_lwr.sv
rtl/dcache/idscp_dc_mshr.sv
rtl/dcache/idscp_dc_sb.sv
rtl/dcache/idscp_dc_stupd.sv
rtl/dcache/idscp_dc_xinv.sv
rtl/dcache/idscp_dc_cbo.sv
rtl/dcache/idscp_dc_excl.sv
rtl/dcache/idscp_dc_park_port.sv
rtl/dcache/idscp_dc_park.sv
rtl/dcache/idscp_dc_prefetch.sv
rtl/dcache/idscp_dc_ctq_pop.sv
rtl/dcache/idscp_dc_wstage.sv
rtl/dcache/idscp_dc_tcm_arb.sv
rtl/dcache/idscp_dc_errlog.sv
rtl/dcache/idscp_dc_issue.sv
rtl/dcache/idscp_dc_mstage.sv
rtl/dcache/idscp_dc_rslot.sv
rtl/dcache/idscp_dc_status.sv
rtl/dcache/idscp_dc_evb.sv
rtl/dcache/idscp_dc_wbev.sv
rtl/dcache/idscp_dc_lop_arb.sv
rtl/dcache/idscp_dc_maint.sv
rtl/dcache/idscp_dc_scrub.sv
rtl/dcache/idscp_dc_lsu.sv
rtl/dcache/idscp_dc_top.sv
