+incdir+rtl/common
rtl/tcm/idscp_tcm_pkg.sv
rtl/tcm/idscp_tcm_amo_alu.sv
rtl/tcm/idscp_tcm_ctrl.sv
rtl/tcm/idscp_tcm_resv.sv
rtl/tcm/idscp_tcm_scrub.sv
rtl/tcm/idscp_tcm_regs.sv
rtl/tcm/idscp_tcm_port.sv
rtl/tcm/idscp_tcm_top.sv
