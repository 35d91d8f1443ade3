+incdir+dv/base
rtl/recovery/idscp_rcv_stq.sv
dv/unit/rcv_stq/tb_rcv_stq.sv
