+incdir+rtl/common
rtl/recovery/idscp_rcv_pkg.sv
rtl/recovery/idscp_rcv_stq.sv
rtl/recovery/idscp_rcv_regs.sv
rtl/recovery/idscp_rcv_csr_ckpt.sv
rtl/recovery/idscp_rcv_hart.sv
rtl/recovery/idscp_rcv_rtmq.sv
rtl/recovery/idscp_rcv_sig.sv
rtl/recovery/idscp_rcv_chk.sv
rtl/recovery/idscp_rcv_pair.sv
rtl/recovery/idscp_rcv_top.sv
