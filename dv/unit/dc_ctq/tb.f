+incdir+dv/base
dv/unit/dc_ctq/tb_dc_ctq.sv
