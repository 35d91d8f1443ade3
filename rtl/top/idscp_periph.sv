// idscp_periph: register-bus fabric and the register blocks of the complex: run controller,
// error management unit with the error-injection registers, context transfer queue, interrupt
// controller with the timer, watchdog with the heartbeat block (always-on domain), and the status
// block. The TCM configuration, segment-table, compute-core and memory self-test blocks live in
// their units and are reached through the tcmcfg_*, segment_*, cmpreg_* and mbist_* ports. Also
// assembles the error-event ports of the error management unit and the interrupt lines of every
// hart.
// Latency: as each block's chapter gives; this module adds no registers of its own.
// Handshakes: valid/ready register-bus requests, valid-only responses (never back-pressured).
`include "idscp_assert.svh"

module idscp_periph #(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain,
    localparam int unsigned N = Cfg.num_cmp_harts,
    localparam int unsigned NumInj = idscp_pkg::num_inj_arrays(Cfg)
) (
    // Clocks and synchronized resets
    input  logic                                        clk_core_i,
    input  logic                                        rst_core_ni,
    input  logic                                        clk_aon_i,
    input  logic                                        rst_aon_ni,
    // Scan test: the watchdog's crossing resets follow the domain resets
    input  logic                                        test_en_i,
    // Register-bus requester: control core, shared segment
    input  logic                                        cc_req_valid_i,
    output logic                                        cc_req_ready_o,
    input  idscp_pkg::rb_req_t                          cc_req_i,
    output logic                                        cc_rsp_valid_o,
    output idscp_pkg::rb_rsp_t                          cc_rsp_o,
    // Register-bus requester: control core, private segment
    input  logic                                        ccp_req_valid_i,
    output logic                                        ccp_req_ready_o,
    input  idscp_pkg::rb_req_t                          ccp_req_i,
    output logic                                        ccp_rsp_valid_o,
    output idscp_pkg::rb_rsp_t                          ccp_rsp_o,
    // Register-bus requester: compute load-store unit
    input  logic                                        cmp_req_valid_i,
    output logic                                        cmp_req_ready_o,
    input  idscp_pkg::rb_req_t                          cmp_req_i,
    output logic                                        cmp_rsp_valid_o,
    output idscp_pkg::rb_rsp_t                          cmp_rsp_o,
    // Register-bus requester: AXI subordinate write channel
    input  logic                                        extw_req_valid_i,
    output logic                                        extw_req_ready_o,
    input  idscp_pkg::rb_req_t                          extw_req_i,
    output logic                                        extw_rsp_valid_o,
    output idscp_pkg::rb_rsp_t                          extw_rsp_o,
    // Register-bus requester: AXI subordinate read channel
    input  logic                                        extr_req_valid_i,
    output logic                                        extr_req_ready_o,
    input  idscp_pkg::rb_req_t                          extr_req_i,
    output logic                                        extr_rsp_valid_o,
    output idscp_pkg::rb_rsp_t                          extr_rsp_o,
    // Register-bus requester: debug system bus
    input  logic                                        dbg_req_valid_i,
    output logic                                        dbg_req_ready_o,
    input  idscp_pkg::rb_req_t                          dbg_req_i,
    output logic                                        dbg_rsp_valid_o,
    output idscp_pkg::rb_rsp_t                          dbg_rsp_o,
    // Register blocks held by other units: TCM configuration, segment table, compute core
    output logic                                        tcmcfg_req_valid_o,
    input  logic                                        tcmcfg_req_ready_i,
    output idscp_pkg::rb_req_t                          tcmcfg_req_o,
    input  logic                                        tcmcfg_rsp_valid_i,
    input  idscp_pkg::rb_rsp_t                          tcmcfg_rsp_i,
    output logic                                        segment_req_valid_o,
    input  logic                                        segment_req_ready_i,
    output idscp_pkg::rb_req_t                          segment_req_o,
    input  logic                                        segment_rsp_valid_i,
    input  idscp_pkg::rb_rsp_t                          segment_rsp_i,
    output logic                                        cmpreg_req_valid_o,
    input  logic                                        cmpreg_req_ready_i,
    output idscp_pkg::rb_req_t                          cmpreg_req_o,
    input  logic                                        cmpreg_rsp_valid_i,
    input  idscp_pkg::rb_rsp_t                          cmpreg_rsp_i,
    // Memory self-test block (private segment, Cfg.mbist), held by the self-test controller
    output logic                                        mbist_req_valid_o,
    input  logic                                        mbist_req_ready_i = 1'b1,
    output idscp_pkg::rb_req_t                          mbist_req_o,
    input  logic                                        mbist_rsp_valid_i = 1'b0,
    input  idscp_pkg::rb_rsp_t                          mbist_rsp_i = '0,
    // Run control of the compute harts (index hart id - 1)
    output idscp_pkg::rc_ctrl_t   [              N-1:0] rc_ctrl_o,
    input  idscp_pkg::rc_status_t [              N-1:0] rc_status_i,
    output logic                  [              N-1:0] rc_resv_clear_o,
    // Watchdog stage-1 time-out level per compute hart (to the recovery unit)
    output logic                  [              N-1:0] wdt_timeout_o,
    // Context queue: hit path and fast-page bus of the load-store unit
    output idscp_pkg::ctq_peek_t  [              N-1:0] ctq_peek_o,
    input  logic                                        ctq_pop_valid_i,
    input  idscp_pkg::hart_id_t                         ctq_pop_hart_i,
    input  logic                                        fp_req_valid_i,
    output logic                                        fp_req_ready_o,
    input  idscp_pkg::rb_req_t                          fp_req_i,
    output logic                                        fp_rsp_valid_o,
    output idscp_pkg::fp_rsp_t                          fp_rsp_o,
    // Per compute hart: its fast-page pop waits (performance-monitor tap)
    output logic                  [              N-1:0] fp_wait_o,
    // Error injection controls to the protected arrays (index idscp_pkg::Inj*)
    output idscp_pkg::inj_ctrl_t  [         NumInj-1:0] inj_o,
    input  logic                  [         NumInj-1:0] inj_done_i,
    // Error events of the units outside this module
    input  idscp_pkg::err_event_t                       err_itcm_i,
    input  idscp_pkg::err_event_t                       err_dtcm0_i,
    input  idscp_pkg::err_event_t                       err_dtcm1_i,
    input  idscp_pkg::err_event_t                       err_scrub_i,
    input  idscp_pkg::err_event_t                       err_tcm_fw_i,
    input  idscp_pkg::err_event_t                       err_ic_i,
    input  idscp_pkg::err_event_t                       err_dc_i,
    input  idscp_pkg::err_event_t                       err_dc_upd_i,
    input  idscp_pkg::err_event_t                       err_cmp_fw_i,
    input  idscp_pkg::err_event_t                       err_rf_i,
    input  idscp_pkg::err_event_t                       err_cc_voter_i,
    input  idscp_pkg::err_event_t                       err_axim_i,
    input  idscp_pkg::err_event_t                       err_axis_i,
    // Status block inputs and cache controls
    input  logic                                        tcm_init_done_i,
    input  logic                  [               31:0] voter_count_i,
    output logic                                        ic_enable_o,
    output logic                                        ic_invalidate_o,
    output logic                                        ic_check_o,
    input  logic                                        ic_check_busy_i,
    output logic                                        dc_enable_o,
    output logic                                        prefetch_enable_o,
    output logic                                        dc_invalidate_o,
    // Write-back D-cache controls (Cfg.wb_dcache): clean-all, flush-all, busy, scrubber
    output logic                                        dc_clean_all_o,
    output logic                                        dc_flush_all_o,
    input  logic                                        dc_maint_busy_i,
    output logic                                        dc_scrub_enable_o,
    output logic                  [               15:0] dc_scrub_period_o,
    // Interrupts: external sources (asynchronous), store bus-error pulses, lines per hart
    input  logic                  [Cfg.irq_sources-1:0] irq_i,
    input  logic                                        cc_bus_err_i,
    input  logic                  [              N-1:0] cmp_bus_err_i,
    output idscp_pkg::hart_irq_t                        cc_irq_o,
    output idscp_pkg::hart_irq_t  [              N-1:0] cmp_irq_o,
    output logic                  [               63:0] mtime_o,
    // Outputs to the SoC: error aggregator (clk_core), watchdog reset request (clk_aon)
    output logic                                        err_uncorrected_o,
    output logic                                        err_fatal_o,
    output logic                                        wdt_reset_req_o
);

  import idscp_pkg::*;
  import idscp_regmap_pkg::*;

  `IDSCP_STATIC_ASSERT(g_cfg_check, idscp_cfg_pkg::cfg_check(Cfg), "idscp_periph: bad Cfg")
  `IDSCP_STATIC_ASSERT(g_wdt_bits, CcLocalWdtBase + N <= 16,
                       "idscp_periph: watchdog interrupts exceed the local interrupt bits")

  // ------------------------------- register-bus fabric ---------------------------------------
  logic    [NumRbBlocks-1:0] blk_req_valid;
  logic    [NumRbBlocks-1:0] blk_req_ready;
  rb_req_t [NumRbBlocks-1:0] blk_req;
  logic    [NumRbBlocks-1:0] blk_rsp_valid;
  rb_rsp_t [NumRbBlocks-1:0] blk_rsp;
  logic                      rb_voter_flag;

  idscp_rb_fabric #(
      .Cfg(Cfg)
  ) u_rb (
      .clk_i           (clk_core_i),
      .rst_ni          (rst_core_ni),
      .cc_req_valid_i  (cc_req_valid_i),
      .cc_req_ready_o  (cc_req_ready_o),
      .cc_req_i        (cc_req_i),
      .cc_rsp_valid_o  (cc_rsp_valid_o),
      .cc_rsp_o        (cc_rsp_o),
      .ccp_req_valid_i (ccp_req_valid_i),
      .ccp_req_ready_o (ccp_req_ready_o),
      .ccp_req_i       (ccp_req_i),
      .ccp_rsp_valid_o (ccp_rsp_valid_o),
      .ccp_rsp_o       (ccp_rsp_o),
      .cmp_req_valid_i (cmp_req_valid_i),
      .cmp_req_ready_o (cmp_req_ready_o),
      .cmp_req_i       (cmp_req_i),
      .cmp_rsp_valid_o (cmp_rsp_valid_o),
      .cmp_rsp_o       (cmp_rsp_o),
      .extw_req_valid_i(extw_req_valid_i),
      .extw_req_ready_o(extw_req_ready_o),
      .extw_req_i      (extw_req_i),
      .extw_rsp_valid_o(extw_rsp_valid_o),
      .extw_rsp_o      (extw_rsp_o),
      .extr_req_valid_i(extr_req_valid_i),
      .extr_req_ready_o(extr_req_ready_o),
      .extr_req_i      (extr_req_i),
      .extr_rsp_valid_o(extr_rsp_valid_o),
      .extr_rsp_o      (extr_rsp_o),
      .dbg_req_valid_i (dbg_req_valid_i),
      .dbg_req_ready_o (dbg_req_ready_o),
      .dbg_req_i       (dbg_req_i),
      .dbg_rsp_valid_o (dbg_rsp_valid_o),
      .dbg_rsp_o       (dbg_rsp_o),
      .blk_req_valid_o (blk_req_valid),
      .blk_req_ready_i (blk_req_ready),
      .blk_req_o       (blk_req),
      .blk_rsp_valid_i (blk_rsp_valid),
      .blk_rsp_i       (blk_rsp),
      .voter_flag_o    (rb_voter_flag)
  );

  // Blocks held by other units.
  assign tcmcfg_req_valid_o         = blk_req_valid[BLK_TCMCFG];
  assign tcmcfg_req_o               = blk_req[BLK_TCMCFG];
  assign blk_req_ready[BLK_TCMCFG]  = tcmcfg_req_ready_i;
  assign blk_rsp_valid[BLK_TCMCFG]  = tcmcfg_rsp_valid_i;
  assign blk_rsp[BLK_TCMCFG]        = tcmcfg_rsp_i;
  assign segment_req_valid_o        = blk_req_valid[BLK_SEGMENT];
  assign segment_req_o              = blk_req[BLK_SEGMENT];
  assign blk_req_ready[BLK_SEGMENT] = segment_req_ready_i;
  assign blk_rsp_valid[BLK_SEGMENT] = segment_rsp_valid_i;
  assign blk_rsp[BLK_SEGMENT]       = segment_rsp_i;
  assign cmpreg_req_valid_o         = blk_req_valid[BLK_CMPREG];
  assign cmpreg_req_o               = blk_req[BLK_CMPREG];
  assign blk_req_ready[BLK_CMPREG]  = cmpreg_req_ready_i;
  assign blk_rsp_valid[BLK_CMPREG]  = cmpreg_rsp_valid_i;
  assign blk_rsp[BLK_CMPREG]        = cmpreg_rsp_i;
  assign mbist_req_valid_o          = blk_req_valid[BLK_MBIST];
  assign mbist_req_o                = blk_req[BLK_MBIST];
  assign blk_req_ready[BLK_MBIST]   = mbist_req_ready_i;
  assign blk_rsp_valid[BLK_MBIST]   = mbist_rsp_valid_i;
  assign blk_rsp[BLK_MBIST]         = mbist_rsp_i;

  // ------------------------------- run controller --------------------------------------------
  logic       rc_irq;
  err_event_t err_quiesce;
  err_event_t err_rc_voter;

  idscp_rc_top #(
      .Cfg(Cfg)
  ) u_rc (
      .clk_i         (clk_core_i),
      .rst_ni        (rst_core_ni),
      .rb_req_valid_i(blk_req_valid[BLK_RUNCTL]),
      .rb_req_ready_o(blk_req_ready[BLK_RUNCTL]),
      .rb_req_i      (blk_req[BLK_RUNCTL]),
      .rb_rsp_valid_o(blk_rsp_valid[BLK_RUNCTL]),
      .rb_rsp_o      (blk_rsp[BLK_RUNCTL]),
      .rc_ctrl_o     (rc_ctrl_o),
      .rc_status_i   (rc_status_i),
      .resv_clear_o  (rc_resv_clear_o),
      .irq_o         (rc_irq),
      .err_o         (err_quiesce),
      .voter_err_o   (err_rc_voter)
  );

  // ------------------------------- context transfer queue ------------------------------------
  // A hart's waiting fast-page pop is cancelled when the run controller starts quiescing it.
  logic       [N-1:0] hart_cancel;
  logic       [N-1:0] hb_set;
  logic       [N-1:0] ctq_handover_irq;
  logic               ctq_done_irq;
  err_event_t         err_ctq_voter;

  for (genvar h = 0; h < N; h++) begin : gen_cancel
    assign hart_cancel[h] = rc_ctrl_o[h].quiesce_req || rc_ctrl_o[h].restart;
  end

  idscp_ctq_top #(
      .Cfg(Cfg)
  ) u_ctq (
      .clk_i         (clk_core_i),
      .rst_ni        (rst_core_ni),
      .rb_req_valid_i(blk_req_valid[BLK_CTQ]),
      .rb_req_ready_o(blk_req_ready[BLK_CTQ]),
      .rb_req_i      (blk_req[BLK_CTQ]),
      .rb_rsp_valid_o(blk_rsp_valid[BLK_CTQ]),
      .rb_rsp_o      (blk_rsp[BLK_CTQ]),
      .peek_o        (ctq_peek_o),
      .pop_valid_i   (ctq_pop_valid_i),
      .pop_hart_i    (ctq_pop_hart_i),
      .fp_req_valid_i(fp_req_valid_i),
      .fp_req_ready_o(fp_req_ready_o),
      .fp_req_i      (fp_req_i),
      .fp_rsp_valid_o(fp_rsp_valid_o),
      .fp_rsp_o      (fp_rsp_o),
      .hart_cancel_i (hart_cancel),
      .hb_set_o      (hb_set),
      .fp_wait_o     (fp_wait_o),
      .handover_irq_o(ctq_handover_irq),
      .done_irq_o    (ctq_done_irq),
      .err_o         (err_ctq_voter)
  );

  // ------------------------------- watchdog and heartbeat ------------------------------------
  logic       [N-1:0] wdt_timeout_irq;
  err_event_t         err_wdt;
  err_event_t         err_wdt_voter;

  idscp_wdt_top #(
      .Cfg(Cfg)
  ) u_wdt (
      .clk_core_i    (clk_core_i),
      .rst_core_ni   (rst_core_ni),
      .clk_aon_i     (clk_aon_i),
      .rst_aon_ni    (rst_aon_ni),
      .test_en_i     (test_en_i),
      .rb_req_valid_i(blk_req_valid[BLK_WDT]),
      .rb_req_ready_o(blk_req_ready[BLK_WDT]),
      .rb_req_i      (blk_req[BLK_WDT]),
      .rb_rsp_valid_o(blk_rsp_valid[BLK_WDT]),
      .rb_rsp_o      (blk_rsp[BLK_WDT]),
      .hb_req_valid_i(blk_req_valid[BLK_HEARTBEAT]),
      .hb_req_ready_o(blk_req_ready[BLK_HEARTBEAT]),
      .hb_req_i      (blk_req[BLK_HEARTBEAT]),
      .hb_rsp_valid_o(blk_rsp_valid[BLK_HEARTBEAT]),
      .hb_rsp_o      (blk_rsp[BLK_HEARTBEAT]),
      .hb_set_i      (hb_set),
      .timeout_irq_o (wdt_timeout_irq),
      .reset_req_o   (wdt_reset_req_o),
      .err_o         (err_wdt),
      .voter_err_o   (err_wdt_voter)
  );

  // The recovery unit takes each hart's stage-1 time-out level.
  assign wdt_timeout_o = wdt_timeout_irq;

  // ------------------------------- error management unit -------------------------------------
  // The voter events of the EMU, the interrupt controller and the status block are declared here,
  // with the event vector that takes them; the EMU's own voter event re-enters its intake.
  err_event_t [NumErrPorts-1:0] events;
  logic                         emu_irq;
  err_event_t                   err_emu_voter;
  err_event_t                   err_intc_voter;
  err_event_t                   err_rb_voter;

  always_comb begin : p_events
    events                      = '0;
    events[ERR_PORT_ITCM]       = err_itcm_i;
    events[ERR_PORT_DTCM0]      = err_dtcm0_i;
    events[ERR_PORT_DTCM1]      = err_dtcm1_i;
    events[ERR_PORT_SCRUB]      = err_scrub_i;
    events[ERR_PORT_TCM_FW]     = err_tcm_fw_i;
    events[ERR_PORT_IC]         = err_ic_i;
    events[ERR_PORT_DC]         = err_dc_i;
    events[ERR_PORT_DC_UPD]     = err_dc_upd_i;
    events[ERR_PORT_CMP_FW]     = err_cmp_fw_i;
    events[ERR_PORT_RF]         = err_rf_i;
    events[ERR_PORT_CC_VOTER]   = err_cc_voter_i;
    events[ERR_PORT_CTQ_VOTER]  = err_ctq_voter;
    events[ERR_PORT_AXIM]       = err_axim_i;
    events[ERR_PORT_AXIS]       = err_axis_i;
    events[ERR_PORT_WDT]        = err_wdt;
    events[ERR_PORT_QUIESCE]    = err_quiesce;
    events[ERR_PORT_WDT_VOTER]  = err_wdt_voter;
    events[ERR_PORT_RC_VOTER]   = err_rc_voter;
    events[ERR_PORT_EMU_VOTER]  = err_emu_voter;
    events[ERR_PORT_INTC_VOTER] = err_intc_voter;
    events[ERR_PORT_RB_VOTER]   = err_rb_voter;
  end

  idscp_emu_top #(
      .Cfg(Cfg)
  ) u_emu (
      .clk_i            (clk_core_i),
      .rst_ni           (rst_core_ni),
      .events_i         (events),
      .rb_req_valid_i   (blk_req_valid[BLK_EMU]),
      .rb_req_ready_o   (blk_req_ready[BLK_EMU]),
      .rb_req_i         (blk_req[BLK_EMU]),
      .rb_rsp_valid_o   (blk_rsp_valid[BLK_EMU]),
      .rb_rsp_o         (blk_rsp[BLK_EMU]),
      .inj_req_valid_i  (blk_req_valid[BLK_INJECT]),
      .inj_req_ready_o  (blk_req_ready[BLK_INJECT]),
      .inj_req_i        (blk_req[BLK_INJECT]),
      .inj_rsp_valid_o  (blk_rsp_valid[BLK_INJECT]),
      .inj_rsp_o        (blk_rsp[BLK_INJECT]),
      .inj_o            (inj_o),
      .inj_done_i       (inj_done_i),
      .irq_o            (emu_irq),
      .err_uncorrected_o(err_uncorrected_o),
      .err_fatal_o      (err_fatal_o),
      .voter_err_o      (err_emu_voter)
  );

  // ------------------------------- interrupt controller and timer ----------------------------
  logic [N:0] meip;
  logic [N:0] mtip;
  logic [N:0] msip;
  logic [N:0] bus_err_irq;

  idscp_intc_top #(
      .Cfg(Cfg)
  ) u_intc (
      .clk_i          (clk_core_i),
      .rst_ni         (rst_core_ni),
      .irq_i          (irq_i),
      .rb_req_valid_i (blk_req_valid[BLK_INTC]),
      .rb_req_ready_o (blk_req_ready[BLK_INTC]),
      .rb_req_i       (blk_req[BLK_INTC]),
      .rb_rsp_valid_o (blk_rsp_valid[BLK_INTC]),
      .rb_rsp_o       (blk_rsp[BLK_INTC]),
      .tmr_req_valid_i(blk_req_valid[BLK_TIMER]),
      .tmr_req_ready_o(blk_req_ready[BLK_TIMER]),
      .tmr_req_i      (blk_req[BLK_TIMER]),
      .tmr_rsp_valid_o(blk_rsp_valid[BLK_TIMER]),
      .tmr_rsp_o      (blk_rsp[BLK_TIMER]),
      .bus_err_i      ({cmp_bus_err_i, cc_bus_err_i}),
      .meip_o         (meip),
      .mtip_o         (mtip),
      .msip_o         (msip),
      .bus_err_irq_o  (bus_err_irq),
      .mtime_o        (mtime_o),
      .voter_err_o    (err_intc_voter)
  );

  // ------------------------------- status block ----------------------------------------------
  idscp_rb_status #(
      .Cfg(Cfg)
  ) u_status (
      .clk_i              (clk_core_i),
      .rst_ni             (rst_core_ni),
      .rb_req_valid_i     (blk_req_valid[BLK_STATUS]),
      .rb_req_ready_o     (blk_req_ready[BLK_STATUS]),
      .rb_req_i           (blk_req[BLK_STATUS]),
      .rb_rsp_valid_o     (blk_rsp_valid[BLK_STATUS]),
      .rb_rsp_o           (blk_rsp[BLK_STATUS]),
      .tcm_init_done_i    (tcm_init_done_i),
      .voter_count_i      (voter_count_i),
      .ic_enable_o        (ic_enable_o),
      .ic_invalidate_o    (ic_invalidate_o),
      .ic_check_o         (ic_check_o),
      .ic_check_busy_i    (ic_check_busy_i),
      .dc_enable_o        (dc_enable_o),
      .prefetch_enable_o  (prefetch_enable_o),
      .dc_invalidate_o    (dc_invalidate_o),
      .dc_clean_all_o     (dc_clean_all_o),
      .dc_flush_all_o     (dc_flush_all_o),
      .dc_maint_busy_i    (dc_maint_busy_i),
      .dc_scrub_enable_o  (dc_scrub_enable_o),
      .dc_scrub_period_o  (dc_scrub_period_o),
      .fabric_voter_flag_i(rb_voter_flag),
      .voter_err_o        (err_rb_voter)
  );

  // ------------------------------- interrupt lines -------------------------------------------
  // Control core: external, timer and software interrupts of target 0, and its local bits (the
  // store bus-error bit is INTC BUSERR bit 0, set by the error responses of the control core's
  // posted register-bus stores).
  always_comb begin : p_cc_irq
    cc_irq_o                           = '0;
    cc_irq_o.meip                      = meip[0];
    cc_irq_o.mtip                      = mtip[0];
    cc_irq_o.msip                      = msip[0];
    cc_irq_o.local_irq[CcLocalEmu]     = emu_irq;
    cc_irq_o.local_irq[CcLocalCtqDone] = ctq_done_irq;
    cc_irq_o.local_irq[CcLocalRunctl]  = rc_irq;
    cc_irq_o.local_irq[CcLocalBusErr]  = bus_err_irq[0];
    for (int unsigned h = 0; h < N; h++) begin
      cc_irq_o.local_irq[CcLocalWdtBase+h] = wdt_timeout_irq[h];
    end
  end

  // Compute harts: target h + 1 of the interrupt controller, hand-over and bus-error bits.
  always_comb begin : p_cmp_irq
    for (int unsigned h = 0; h < N; h++) begin
      cmp_irq_o[h]                           = '0;
      cmp_irq_o[h].meip                      = meip[h+1];
      cmp_irq_o[h].mtip                      = mtip[h+1];
      cmp_irq_o[h].msip                      = msip[h+1];
      cmp_irq_o[h].local_irq[CmpLocalCtq]    = ctq_handover_irq[h];
      cmp_irq_o[h].local_irq[CmpLocalBusErr] = bus_err_irq[h+1];
    end
  end

  `IDSCP_ASSERT_KNOWN(a_cc_irq_known, cc_irq_o, clk_core_i, rst_core_ni)
  `IDSCP_ASSERT_KNOWN(a_cmp_irq_known, cmp_irq_o, clk_core_i, rst_core_ni)
  `IDSCP_ASSERT_KNOWN(a_err_out_known, {err_uncorrected_o, err_fatal_o}, clk_core_i, rst_core_ni)

endmodule
