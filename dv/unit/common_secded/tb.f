+incdir+dv/base
dv/unit/common_secded/tb_common_secded.sv
