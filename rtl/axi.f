+incdir+rtl/common
rtl/axi/idscp_axis_pkg.sv
rtl/axi/idscp_axim_segtab.sv
rtl/axi/idscp_axim_xtab.sv
rtl/axi/idscp_axim_txn.sv
rtl/axi/idscp_axim_top.sv
rtl/axi/idscp_axis_rd.sv
rtl/axi/idscp_axis_wr.sv
rtl/axi/idscp_axis_top.sv
