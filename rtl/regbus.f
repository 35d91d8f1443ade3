+incdir+rtl/common
rtl/regbus/idscp_rb_queue.sv
rtl/regbus/idscp_rb_priv.sv
rtl/regbus/idscp_rb_fabric.sv
rtl/regbus/idscp_rb_status.sv
