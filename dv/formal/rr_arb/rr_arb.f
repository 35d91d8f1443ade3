-D FORMAL
-D SYNTHESIS
-I .
idscp_rr_arb.sv
idscp_fv_rr_arb.sv
--top idscp_fv_rr_arb
