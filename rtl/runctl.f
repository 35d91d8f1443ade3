rtl/runctl/idscp_rc_top.sv
