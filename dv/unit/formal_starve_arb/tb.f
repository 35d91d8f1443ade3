+incdir+dv/formal
dv/formal/starve_arb/idscp_fv_starve_arb.sv
dv/unit/formal_starve_arb/tb_formal_starve_arb.sv
