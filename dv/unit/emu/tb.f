+incdir+dv/base
+incdir+dv/ref
+incdir+dv/unit/emu
dv/base/idscp_dv_pkg.sv
dv/ref/idscp_ref_pkg.sv
dv/unit/emu/idscp_emu_if.sv
dv/unit/emu/idscp_emu_tb_pkg.sv
dv/unit/emu/tb_emu.sv
