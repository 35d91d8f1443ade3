+incdir+dv/formal
dv/formal/fifo/idscp_fv_fifo.sv
dv/unit/formal_fifo/tb_formal_fifo.sv
