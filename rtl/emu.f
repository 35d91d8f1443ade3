+incdir+rtl/common
rtl/emu/idscp_emu_pkg.sv
rtl/emu/idscp_emu_bank.sv
rtl/emu/idscp_emu_regs.sv
rtl/emu/idscp_emu_inject.sv
rtl/emu/idscp_emu_top.sv
