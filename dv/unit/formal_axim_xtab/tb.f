+incdir+dv/formal
rtl/axi/idscp_axim_xtab.sv
dv/formal/axim_xtab/idscp_fv_axim_xtab.sv
dv/unit/formal_axim_xtab/tb_formal_axim_xtab.sv
