// idscp_rbs_upset_paths.svh: the triplicated registers (idscp_tmr_reg instances below the
// design instance) of the status block that tb_rb_status upsets. Each line
//   `RBS_UPSET_REG(<index>, <path of an idscp_tmr_reg instance>)
// expands to one case item: the force and release of one bit of copy_a_q, copy_b_q or copy_c_q.
`RBS_UPSET_REG(UpIcEnable, u_ic_enable_q)
`RBS_UPSET_REG(UpDcEnable, u_dc_enable_q)
`RBS_UPSET_REG(UpPrefetch, u_prefetch_q)
`RBS_UPSET_REG(UpIcInv, u_ic_inv_q)
`RBS_UPSET_REG(UpIcChk, u_ic_chk_q)
`RBS_UPSET_REG(UpDcInv, u_dc_inv_q)
`RBS_UPSET_REG(UpRspValid, u_rsp_valid_q)
`RBS_UPSET_REG(UpRsp, u_rsp_q)
`RBS_UPSET_REG(UpVoter, u_voter_valid)
