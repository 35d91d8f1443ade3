rtl/ctq/idscp_ctq_pkg.sv
rtl/ctq/idscp_ctq_store.sv
rtl/ctq/idscp_ctq_ctrl.sv
rtl/ctq/idscp_ctq_fp.sv
rtl/ctq/idscp_ctq_top.sv
