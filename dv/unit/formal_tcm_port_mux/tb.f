+incdir+dv/formal
rtl/top/idscp_tcm_port_mux.sv
dv/formal/tcm_port_mux/idscp_fv_tcm_port_mux.sv
dv/unit/formal_tcm_port_mux/tb_formal_tcm_port_mux.sv
