+incdir+dv/base
dv/unit/common_cdc/tb_common_cdc.sv
