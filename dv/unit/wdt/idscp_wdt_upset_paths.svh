// idscp_wdt_upset_paths.svh: the registers and synchronizer stages of the watchdog that the
// upset phase of tb_wdt hits, as paths below the design instance (the same in both
// configurations). Each line
//   `IDSCP_WDT_UPSET(<index>, <kind>, <path>)
// names a triplicated register (kind UpsetAon or UpsetCore: an idscp_tmr_reg instance of that
// clock domain; one bit of copy_a_q, copy_b_q or copy_c_q is flipped) or a synchronizer stage
// (kind UpsetSyncAon or UpsetSyncCore: the flop itself; one bit is flipped). The includer
// defines IDSCP_WDT_UPSET. IDSCP_WDT_UPSET_NUM is the number of entries.
`define IDSCP_WDT_UPSET_NUM 55
`ifdef IDSCP_WDT_UPSET
// Always-on registers: the counter, CTRL, limits, MONITOR, FLAGS, STATUS, RESET_CAUSE, the
// expiry state, the reset request, the event bits, the response register, the voter flag.
`IDSCP_WDT_UPSET(0, UpsetAon, u_aon.u_count_q)
`IDSCP_WDT_UPSET(1, UpsetAon, u_aon.u_enable_q)
`IDSCP_WDT_UPSET(2, UpsetAon, u_aon.u_lock_q)
`IDSCP_WDT_UPSET(3, UpsetAon, u_aon.u_status_q)
`IDSCP_WDT_UPSET(4, UpsetAon, u_aon.u_stage2_st_q)
`IDSCP_WDT_UPSET(5, UpsetAon, u_aon.u_stage1_q)
`IDSCP_WDT_UPSET(6, UpsetAon, u_aon.u_stage2_q)
`IDSCP_WDT_UPSET(7, UpsetAon, u_aon.u_monitor_q)
`IDSCP_WDT_UPSET(8, UpsetAon, u_aon.u_flags_q)
`IDSCP_WDT_UPSET(9, UpsetAon, u_aon.u_s1_done_q)
`IDSCP_WDT_UPSET(10, UpsetAon, u_aon.u_s2_done_q)
`IDSCP_WDT_UPSET(11, UpsetAon, u_aon.u_reset_req_q)
`IDSCP_WDT_UPSET(12, UpsetAon, u_aon.u_cause_s2_q)
`IDSCP_WDT_UPSET(13, UpsetAon, u_aon.u_cause_missed_q)
`IDSCP_WDT_UPSET(14, UpsetAon, u_aon.u_cause_count_q)
`IDSCP_WDT_UPSET(15, UpsetAon, u_aon.u_evt_pend_q)
`IDSCP_WDT_UPSET(16, UpsetAon, u_aon.u_rsp_hold_q)
`IDSCP_WDT_UPSET(17, UpsetAon, u_aon.u_verr_pend_q)
// Always-on side of the crossings and of the crossing reset.
`IDSCP_WDT_UPSET(18, UpsetAon, u_rst.u_core_up_hist_q)
`IDSCP_WDT_UPSET(19, UpsetAon, u_cdc_acc.u_dst_req_hist_q)
`IDSCP_WDT_UPSET(20, UpsetAon, u_cdc_acc.u_dst_ack_q)
`IDSCP_WDT_UPSET(21, UpsetAon, u_cdc_rdata.u_src_req_q)
`IDSCP_WDT_UPSET(22, UpsetAon, u_cdc_rdata.u_src_data_q)
`IDSCP_WDT_UPSET(23, UpsetAon, u_cdc_hb.u_dst_ack_q)
`IDSCP_WDT_UPSET(24, UpsetAon, u_cdc_evt.u_src_req_q)
`IDSCP_WDT_UPSET(25, UpsetAon, u_cdc_verr.u_src_req_q)
// Core-domain registers: the WDT block, the heartbeat block, the sticky heartbeat requests, the
// events, the level samples, the voter event.
`IDSCP_WDT_UPSET(26, UpsetCore, u_core.u_busy_q)
`IDSCP_WDT_UPSET(27, UpsetCore, u_core.u_rsp_valid_q)
`IDSCP_WDT_UPSET(28, UpsetCore, u_core.u_rsp_q)
`IDSCP_WDT_UPSET(29, UpsetCore, u_core.u_hb_rsp_valid_q)
`IDSCP_WDT_UPSET(30, UpsetCore, u_core.u_hb_pend_q)
`IDSCP_WDT_UPSET(31, UpsetCore, u_core.u_hb_fly_q)
`IDSCP_WDT_UPSET(32, UpsetCore, u_core.u_evt_q)
`IDSCP_WDT_UPSET(33, UpsetCore, u_core.u_err_q)
`IDSCP_WDT_UPSET(34, UpsetCore, u_core.u_flags_hist_q)
`IDSCP_WDT_UPSET(35, UpsetCore, u_core.u_status_hist_q)
`IDSCP_WDT_UPSET(36, UpsetCore, u_core.u_voter_evt_q)
// Core-domain side of the crossings and of the crossing reset.
`IDSCP_WDT_UPSET(37, UpsetCore, u_rst.u_core_up_q)
`IDSCP_WDT_UPSET(38, UpsetCore, u_rst.u_seen_low_q)
`IDSCP_WDT_UPSET(39, UpsetCore, u_cdc_acc.u_src_req_q)
`IDSCP_WDT_UPSET(40, UpsetCore, u_cdc_hb.u_src_data_q)
`IDSCP_WDT_UPSET(41, UpsetCore, u_cdc_evt.u_dst_ack_q)
// Synchronizer stages in clk_aon: request of the access and heartbeat crossings, acknowledge of
// the read-data, event and voter-event crossings, both synchronizers of the crossing reset.
`IDSCP_WDT_UPSET(42, UpsetSyncAon, u_cdc_acc.u_sync_req.meta_q)
`IDSCP_WDT_UPSET(43, UpsetSyncAon, u_cdc_acc.u_sync_req.sync_q)
`IDSCP_WDT_UPSET(44, UpsetSyncAon, u_cdc_hb.u_sync_req.sync_q)
`IDSCP_WDT_UPSET(45, UpsetSyncAon, u_cdc_rdata.u_sync_ack.meta_q)
`IDSCP_WDT_UPSET(46, UpsetSyncAon, u_cdc_evt.u_sync_ack.sync_q)
`IDSCP_WDT_UPSET(47, UpsetSyncAon, u_rst.u_core_rst_aon.sync_q)
`IDSCP_WDT_UPSET(48, UpsetSyncAon, u_rst.u_core_up_aon.meta_q)
// Synchronizer stages in clk_core: request of the read-data, event and voter-event crossings,
// acknowledge of the access crossing, the FLAGS and STATUS levels, the crossing reset.
`IDSCP_WDT_UPSET(49, UpsetSyncCore, u_cdc_rdata.u_sync_req.sync_q)
`IDSCP_WDT_UPSET(50, UpsetSyncCore, u_cdc_evt.u_sync_req.meta_q)
`IDSCP_WDT_UPSET(51, UpsetSyncCore, u_cdc_acc.u_sync_ack.sync_q)
`IDSCP_WDT_UPSET(52, UpsetSyncCore, u_core.u_sync_flags.sync_q)
`IDSCP_WDT_UPSET(53, UpsetSyncCore, u_core.u_sync_status.meta_q)
`IDSCP_WDT_UPSET(54, UpsetSyncCore, u_rst.u_aon_up_core.sync_q)
`endif
