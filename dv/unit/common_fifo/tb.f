+incdir+dv/base
dv/unit/common_fifo/tb_common_fifo.sv
