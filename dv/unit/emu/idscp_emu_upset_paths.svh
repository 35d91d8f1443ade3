// idscp_emu_upset_paths.svh: table of the triplicated registers of the error management unit
// that the EMU bench's upsets hit, as paths below the unit's instance. Each line
//   `IDSCP_EMU_UPSET_REG(<index>, <kind>, <path of an idscp_tmr_reg instance>)
// expands (in tb_emu, with IDSCP_EMU_UPSET_REG defined) to the force and release of one bit of
// copy_a_q, copy_b_q or copy_c_q, or (in the test) to the register's kind and path. VB is the
// bank of the voter sources (server-main 5, bring-up 1). Kinds:
// intake (event input register), record (a record field), control (valid, overflow, control
// bits, response valid, outputs), counter, sequence, injection, voter (the event register).
`ifndef IDSCP_EMU_UPSET_NUM
`define IDSCP_EMU_UPSET_NUM 30
`endif
`ifdef IDSCP_EMU_UPSET_REG
`IDSCP_EMU_UPSET_REG(0, "intake", gen_ev_q[0].u_ev_valid_q)
`IDSCP_EMU_UPSET_REG(1, "intake", gen_ev_q[3].u_ev_payload_q)
`IDSCP_EMU_UPSET_REG(2, "intake", gen_ev_q[18].u_ev_valid_q)
`IDSCP_EMU_UPSET_REG(3, "intake", gen_ev_q[18].u_ev_payload_q)
`IDSCP_EMU_UPSET_REG(4, "record", gen_bank[0].u_bank.u_rec_addr_q)
`IDSCP_EMU_UPSET_REG(5, "record", gen_bank[0].u_bank.u_rec_syndrome_q)
`IDSCP_EMU_UPSET_REG(6, "record", gen_bank[0].u_bank.u_rec_sev_q)
`IDSCP_EMU_UPSET_REG(7, "record", gen_bank[0].u_bank.u_rec_src_q)
`IDSCP_EMU_UPSET_REG(8, "record", gen_bank[0].u_bank.u_rec_hart_q)
`IDSCP_EMU_UPSET_REG(9, "control", gen_bank[0].u_bank.u_rec_valid_q)
`IDSCP_EMU_UPSET_REG(10, "control", gen_bank[0].u_bank.u_rec_ovf_q)
`IDSCP_EMU_UPSET_REG(11, "counter", gen_bank[0].u_bank.u_count_q)
`IDSCP_EMU_UPSET_REG(12, "sequence", gen_bank[0].u_bank.u_seq_q)
`IDSCP_EMU_UPSET_REG(13, "counter", gen_bank[1].u_bank.u_ce_inc_q)
`IDSCP_EMU_UPSET_REG(14, "control", gen_bank[1].u_bank.u_thresh_q)
`IDSCP_EMU_UPSET_REG(15, "control", gen_bank[1].u_bank.u_ctrl_q)
`IDSCP_EMU_UPSET_REG(16, "control", gen_bank[1].u_bank.u_th_reached_q)
`IDSCP_EMU_UPSET_REG(17, "control", gen_bank[VB].u_bank.u_rec_valid_q)
`IDSCP_EMU_UPSET_REG(18, "record", gen_bank[VB].u_bank.u_rec_src_q)
`IDSCP_EMU_UPSET_REG(19, "counter", gen_bank[VB].u_bank.u_count_q)
`IDSCP_EMU_UPSET_REG(20, "sequence", gen_bank[VB].u_bank.u_seq_q)
`IDSCP_EMU_UPSET_REG(21, "counter", u_regs.u_stale_cnt_q)
`IDSCP_EMU_UPSET_REG(22, "control", u_regs.u_rsp_valid_q)
`IDSCP_EMU_UPSET_REG(23, "record", u_regs.u_rsp_q)
`IDSCP_EMU_UPSET_REG(24, "injection", u_inject.gen_inj[0].u_inj_q)
`IDSCP_EMU_UPSET_REG(25, "injection", u_inject.u_rsp_rdata_q)
`IDSCP_EMU_UPSET_REG(26, "control", u_err_fatal_q)
`IDSCP_EMU_UPSET_REG(27, "voter", u_voter_err_q)
`IDSCP_EMU_UPSET_REG(28, "control", u_err_uncorrected_q)
`IDSCP_EMU_UPSET_REG(29, "control", u_inject.u_rsp_valid_q)
`endif
