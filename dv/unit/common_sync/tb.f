+incdir+dv/base
dv/unit/common_sync/tb_common_sync.sv
