// tb_intc_upset_paths.svh: table of the triplicated registers of idscp_intc_top that the upset
// phases of tb_intc hit, as paths below the unit instance, with the kind of register. Each line
//   `TB_INTC_UPSET_REG(<index>, <path of an idscp_tmr_reg instance>)
// expands (in tb_intc) to the force and release of one bit of copy_a_q, copy_b_q or copy_c_q.
// TB_INTC_UPSET_NUM is the number of entries; tb_intc_upset_kind names the kind of each. The
// paths follow the instance names of the interrupt-controller chapter (generate indices: target
// 0 and N, group 0 and the last group, hart 0 and N).
`define TB_INTC_UPSET_NUM 36
`ifdef TB_INTC_UPSET_REG
`TB_INTC_UPSET_REG(0, u_gateway.u_sample1_q)
`TB_INTC_UPSET_REG(1, u_gateway.u_sample2_q)
`TB_INTC_UPSET_REG(2, u_gateway.u_level_q)
`TB_INTC_UPSET_REG(3, u_gateway.u_pending_q)
`TB_INTC_UPSET_REG(4, u_gateway.u_in_service_q)
`TB_INTC_UPSET_REG(5, u_gateway.u_owner_q)
`TB_INTC_UPSET_REG(6, u_regs.u_prio_q)
`TB_INTC_UPSET_REG(7, u_regs.u_edge_q)
`TB_INTC_UPSET_REG(8, u_regs.u_buserr_q)
`TB_INTC_UPSET_REG(9, u_regs.u_claim_p1_q)
`TB_INTC_UPSET_REG(10, u_regs.u_claim_p2_q)
`TB_INTC_UPSET_REG(11, u_regs.u_claim_tgt_q)
`TB_INTC_UPSET_REG(12, u_regs.u_claim_dbg_q)
`TB_INTC_UPSET_REG(13, u_regs.u_rsp_valid_q)
`TB_INTC_UPSET_REG(14, u_regs.u_rsp_q)
`TB_INTC_UPSET_REG(15, u_regs.gen_tgt[0].u_enable_q)
`TB_INTC_UPSET_REG(16, u_regs.gen_tgt[N].u_enable_q)
`TB_INTC_UPSET_REG(17, u_regs.gen_tgt[0].u_thr_q)
`TB_INTC_UPSET_REG(18, u_regs.gen_tgt[N].u_thr_q)
`TB_INTC_UPSET_REG(19, gen_target[0].u_search.gen_group[0].u_grp_prio_q)
`TB_INTC_UPSET_REG(20, gen_target[0].u_search.gen_group[LastGroup].u_grp_leaf_q)
`TB_INTC_UPSET_REG(21, gen_target[N].u_search.gen_group[0].u_grp_leaf_q)
`TB_INTC_UPSET_REG(22, gen_target[N].u_search.gen_group[LastGroup].u_grp_prio_q)
`TB_INTC_UPSET_REG(23, gen_target[0].u_search.u_valid_q)
`TB_INTC_UPSET_REG(24, gen_target[N].u_search.u_id_q)
`TB_INTC_UPSET_REG(25, u_timer.u_mtime_lo_q)
`TB_INTC_UPSET_REG(26, u_timer.u_mtime_hi_q)
`TB_INTC_UPSET_REG(27, u_timer.u_carry_q)
`TB_INTC_UPSET_REG(28, u_timer.gen_hart[0].u_cmp_lo_q)
`TB_INTC_UPSET_REG(29, u_timer.gen_hart[N].u_cmp_hi_q)
`TB_INTC_UPSET_REG(30, u_timer.gen_hart[0].u_msip_q)
`TB_INTC_UPSET_REG(31, u_timer.gen_hart[N].u_cmp_s1_q)
`TB_INTC_UPSET_REG(32, u_timer.gen_hart[0].u_mtip_q)
`TB_INTC_UPSET_REG(33, u_timer.u_rsp_valid_q)
`TB_INTC_UPSET_REG(34, u_timer.u_rsp_q)
`TB_INTC_UPSET_REG(35, u_voter_err_q)
`endif
