-D FORMAL
-D SYNTHESIS
-I .
idscp_starve_arb.sv
idscp_fv_starve_arb.sv
--top idscp_fv_starve_arb
