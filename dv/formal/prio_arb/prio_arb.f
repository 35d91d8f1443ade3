-D FORMAL
-D SYNTHESIS
-I .
idscp_prio_arb.sv
idscp_fv_prio_arb.sv
--top idscp_fv_prio_arb
