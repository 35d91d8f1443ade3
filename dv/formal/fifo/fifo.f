-D FORMAL
-D SYNTHESIS
-I .
idscp_fifo.sv
idscp_fv_fifo.sv
--top idscp_fv_fifo
