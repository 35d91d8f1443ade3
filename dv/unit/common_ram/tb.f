+incdir+dv/base
dv/unit/common_ram/tb_common_ram.sv
