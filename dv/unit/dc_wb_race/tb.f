+incdir+dv/base
dv/unit/dc_wb_race/tb_dc_wb_race.sv
