+incdir+dv/formal
dv/formal/prio_arb/idscp_fv_prio_arb.sv
dv/unit/formal_prio_arb/tb_formal_prio_arb.sv
