+incdir+dv/base
dv/unit/ic_parity/tb_ic_parity.sv
