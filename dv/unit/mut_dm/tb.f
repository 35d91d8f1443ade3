+incdir+dv/base
dv/base/idscp_dv_pkg.sv
dv/unit/mut_dm/tb_mut_dm.sv
