+incdir+dv/base
dv/unit/common_arb/tb_common_arb.sv
