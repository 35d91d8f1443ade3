+incdir+rtl/common
rtl/intc/idscp_intc_pkg.sv
rtl/intc/idscp_intc_max_tree.sv
rtl/intc/idscp_intc_gateway.sv
rtl/intc/idscp_intc_search.sv
rtl/intc/idscp_intc_regs.sv
rtl/intc/idscp_intc_timer.sv
rtl/intc/idscp_intc_top.sv
