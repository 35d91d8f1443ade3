+incdir+dv/formal
dv/formal/rr_arb/idscp_fv_rr_arb.sv
dv/unit/formal_rr_arb/tb_formal_rr_arb.sv
