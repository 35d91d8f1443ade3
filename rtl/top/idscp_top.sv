// idscp_top: the Idaho-SCP system control core complex.
// Control core (hart 0, triplicated), compute core (harts 1..N), TCM subsystem, AXI4 manager and
// subordinate, debug module, the instruction trace unit (Cfg.trace), and the register-bus fabric
// with its register blocks (idscp_periph: run controller, error management unit, context
// transfer queue, interrupt controller and timer, watchdog, status). Configuration from one
// parameter of type idscp_cfg_pkg::cfg_t. Clocks clk_core_i (400 MHz) and clk_aon_i (100 MHz,
// always-on domain: the watchdog), asynchronous to each other; resets are active low, asserted
// asynchronously and released through idscp_reset_sync in each domain; rst_core_ni alone resets
// everything except the watchdog's always-on domain, rst_aon_ni is asserted only at power-on.
// The boot-hold strap keeps the control core from fetching until the SoC sets
// BOOT_CTRL.release through the AXI subordinate. With Cfg.mbist the memory self-test controller
// (strap mbist_strap_i, APB window 0x400, private block BLK_MBIST) tests every RAM array; the
// control core is held while a test runs.
// Latency: the interfaces' latencies are those of the units (doc/integration.rst); the top
// level adds no registers.
`include "idscp_assert.svh"

module idscp_top #(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain
) (
    // Clocks, resets, test
    input  logic                                          clk_core_i,
    input  logic                                          rst_core_ni,
    input  logic                                          clk_aon_i,
    input  logic                                          rst_aon_ni,
    input  logic                                          test_en_i,
    // Straps (static while the complex is in reset)
    input  idscp_pkg::addr_t                              boot_addr_i,
    input  logic                                          boot_hold_i,
    input  logic                                          mbist_strap_i,
    // AXI4 manager (64-bit data, 40-bit address, RUSER = poison)
    output logic                                          m_aw_valid_o,
    input  logic                                          m_aw_ready_i,
    output idscp_axi_pkg::axim_ax_t                       m_aw_o,
    output logic                                          m_w_valid_o,
    input  logic                                          m_w_ready_i,
    output idscp_axi_pkg::axim_w_t                        m_w_o,
    input  logic                                          m_b_valid_i,
    output logic                                          m_b_ready_o,
    input  idscp_axi_pkg::axim_b_t                        m_b_i,
    output logic                                          m_ar_valid_o,
    input  logic                                          m_ar_ready_i,
    output idscp_axi_pkg::axim_ax_t                       m_ar_o,
    input  logic                                          m_r_valid_i,
    output logic                                          m_r_ready_o,
    input  idscp_axi_pkg::axim_r_t                        m_r_i,
    // AXI4 subordinate (32-bit data): boot loading and register access
    input  logic                                          s_aw_valid_i,
    output logic                                          s_aw_ready_o,
    input  idscp_axi_pkg::axis_ax_t                       s_aw_i,
    input  logic                                          s_w_valid_i,
    output logic                                          s_w_ready_o,
    input  idscp_axi_pkg::axis_w_t                        s_w_i,
    output logic                                          s_b_valid_o,
    input  logic                                          s_b_ready_i,
    output idscp_axi_pkg::axis_b_t                        s_b_o,
    input  logic                                          s_ar_valid_i,
    output logic                                          s_ar_ready_o,
    input  idscp_axi_pkg::axis_ax_t                       s_ar_i,
    output logic                                          s_r_valid_o,
    input  logic                                          s_r_ready_i,
    output idscp_axi_pkg::axis_r_t                        s_r_o,
    // APB4 debug port (clk_core)
    input  logic                                          apb_psel_i,
    input  logic                                          apb_penable_i,
    input  logic                                          apb_pwrite_i,
    input  logic                    [               11:0] apb_paddr_i,
    input  logic                    [               31:0] apb_pwdata_i,
    input  logic                    [                3:0] apb_pstrb_i,
    output logic                                          apb_pready_o,
    output logic                    [               31:0] apb_prdata_o,
    output logic                                          apb_pslverr_o,
    // External interrupt sources (asynchronous)
    input  logic                    [Cfg.irq_sources-1:0] irq_i,
    // Error outputs towards the SoC error aggregator
    output logic                                          err_uncorrected_o,
    output logic                                          err_fatal_o,
    // Watchdog core-reset request (clk_aon domain), held until the watchdog sees rst_core_ni
    output logic                                          wdt_reset_req_o,
    // Retire records (for trace and testbenches)
    output idscp_pkg::retire_t                            cc_retire_o,
    output idscp_pkg::retire_t                            cmp_retire_o
);

  import idscp_pkg::*;
  import idscp_cmp_pkg::hpm_ext_t;
  import idscp_cmp_pkg::HpmCorrSrcs;
  import idscp_cmp_pkg::hpm_corrected;

  localparam int unsigned NumHarts = Cfg.num_cmp_harts;
  localparam int unsigned NumInj = num_inj_arrays(Cfg);
  localparam int unsigned NumMbist = idscp_mbist_pkg::NumMbistArrays;

  `IDSCP_STATIC_ASSERT(gen_cfg_check, idscp_cfg_pkg::cfg_check(Cfg), "illegal configuration")

  // ------------------------------- resets ----------------------------------------------------
  logic rst_n;
  logic rst_aon_n;

  idscp_reset_sync u_rst_core_sync (
      .clk_i    (clk_core_i),
      .rst_ni   (rst_core_ni),
      .test_en_i(test_en_i),
      .rst_no   (rst_n)
  );

  idscp_reset_sync u_rst_aon_sync (
      .clk_i    (clk_aon_i),
      .rst_ni   (rst_aon_ni),
      .test_en_i(test_en_i),
      .rst_no   (rst_aon_n)
  );

  // ------------------------------- interconnect signals -------------------------------------
  // TCM ports
  logic     cci_req_valid;
  logic     cci_req_ready;
  logic     cci_rsp_valid;
  tcm_req_t cci_req;
  tcm_rsp_t cci_rsp;
  logic     cci_raw_valid;
  dword_t   cci_raw_rdata;
  logic     cci_raw_syn;
  logic     ccd_req_valid;
  logic     ccd_req_ready;
  logic     ccd_rsp_valid;
  tcm_req_t ccd_req;
  tcm_rsp_t ccd_rsp;
  logic     ccd_raw_valid;
  dword_t   ccd_raw_rdata;
  logic     ccd_raw_syn;
  logic     cmpi_req_valid;
  logic     cmpi_req_ready;
  logic     cmpi_rsp_valid;
  tcm_req_t cmpi_req;
  tcm_rsp_t cmpi_rsp;
  logic     cmpd_req_valid;
  logic     cmpd_req_ready;
  logic     cmpd_rsp_valid;
  tcm_req_t cmpd_req;
  tcm_rsp_t cmpd_rsp;
  logic     ext_req_valid;
  logic     ext_req_ready;
  logic     ext_rsp_valid;
  tcm_req_t ext_req;
  tcm_rsp_t ext_rsp;
  // Requesters merged into the external TCM port: AXI subordinate write and read channels and
  // the debug system bus
  localparam int unsigned ExtTcmAxisW = 0;
  localparam int unsigned ExtTcmAxisR = 1;
  localparam int unsigned ExtTcmDbg = 2;
  localparam int unsigned NumExtTcm = 3;
  logic         [  NumExtTcm-1:0]                ext_mux_req_valid;
  logic         [  NumExtTcm-1:0]                ext_mux_req_ready;
  logic         [  NumExtTcm-1:0]                ext_mux_rsp_valid;
  tcm_req_t     [  NumExtTcm-1:0]                ext_mux_req;
  tcm_rsp_t                                      ext_mux_rsp;

  // Memory ports into the AXI manager, indexed by mem_src_e
  logic         [ NumMemSrcs-1:0]                mem_req_valid;
  logic         [ NumMemSrcs-1:0]                mem_req_ready;
  logic         [ NumMemSrcs-1:0]                mem_rsp_valid;
  mem_req_t     [ NumMemSrcs-1:0]                mem_req;
  mem_rsp_t     [ NumMemSrcs-1:0]                mem_rsp;

  // Register-bus requesters
  logic                                          cc_rbs_req_valid;
  logic                                          cc_rbs_req_ready;
  logic                                          cc_rbs_rsp_valid;
  rb_req_t                                       cc_rbs_req;
  rb_rsp_t                                       cc_rbs_rsp;
  logic                                          cc_rbp_req_valid;
  logic                                          cc_rbp_req_ready;
  logic                                          cc_rbp_rsp_valid;
  rb_req_t                                       cc_rbp_req;
  rb_rsp_t                                       cc_rbp_rsp;
  logic                                          cmp_rb_req_valid;
  logic                                          cmp_rb_req_ready;
  logic                                          cmp_rb_rsp_valid;
  rb_req_t                                       cmp_rb_req;
  rb_rsp_t                                       cmp_rb_rsp;
  logic                                          extw_req_valid;
  logic                                          extw_req_ready;
  logic                                          extw_rsp_valid;
  rb_req_t                                       extw_req;
  rb_rsp_t                                       extw_rsp;
  logic                                          extr_req_valid;
  logic                                          extr_req_ready;
  logic                                          extr_rsp_valid;
  rb_req_t                                       extr_req;
  rb_rsp_t                                       extr_rsp;
  logic                                          dbg_rb_req_valid;
  logic                                          dbg_rb_req_ready;
  logic                                          dbg_rb_rsp_valid;
  rb_req_t                                       dbg_rb_req;
  rb_rsp_t                                       dbg_rb_rsp;
  // Register blocks held by the TCM subsystem and the AXI manager
  logic                                          tcmcfg_req_valid;
  logic                                          tcmcfg_req_ready;
  logic                                          tcmcfg_rsp_valid;
  rb_req_t                                       tcmcfg_req;
  rb_rsp_t                                       tcmcfg_rsp;
  logic                                          segment_req_valid;
  logic                                          segment_req_ready;
  logic                                          segment_rsp_valid;
  rb_req_t                                       segment_req;
  rb_rsp_t                                       segment_rsp;
  logic                                          cmpreg_req_valid;
  logic                                          cmpreg_req_ready;
  logic                                          cmpreg_rsp_valid;
  rb_req_t                                       cmpreg_req;
  rb_rsp_t                                       cmpreg_rsp;
  // Watchdog stage-1 time-out level per compute hart (recovery unit)
  logic         [   NumHarts-1:0]                wdt_timeout;

  // Fast page and context queue hit path
  logic                                          fp_req_valid;
  logic                                          fp_req_ready;
  logic                                          fp_rsp_valid;
  rb_req_t                                       fp_req;
  fp_rsp_t                                       fp_rsp;
  ctq_peek_t    [   NumHarts-1:0]                ctq_peek;
  logic                                          ctq_pop_valid;
  hart_id_t                                      ctq_pop_hart;

  // Debug access
  dbg_req_t                                      cc_dbg_req;
  dbg_rsp_t                                      cc_dbg_rsp;
  dbg_req_t     [   NumHarts-1:0]                cmp_dbg_req;
  dbg_rsp_t     [   NumHarts-1:0]                cmp_dbg_rsp;
  dbg_trigger_t [NumTriggers-1:0]                cc_dbg_trig;
  dbg_trigger_t [NumTriggers-1:0][ NumHarts-1:0] cmp_dbg_trig;

  // Run control, configuration, status
  rc_ctrl_t     [   NumHarts-1:0]                rc_ctrl;
  rc_status_t   [   NumHarts-1:0]                rc_status;
  logic         [   NumHarts-1:0]                rc_resv_clear;
  logic         [   NumHarts-1:0]                trap_resv_clear;
  logic         [   NumHarts-1:0]                resv_clear;
  logic         [   NumHarts-1:0]                hart_restart;
  seg_attr_t    [NumSegments-1:0]                seg_attr;
  fw_window_t                                    fw_window;
  logic                                          tcm_init_done;
  logic                                          boot_release;
  logic                                          cc_fetch_enable;
  logic                                          ic_enable;
  logic                                          ic_invalidate;
  logic                                          ic_check;
  logic                                          ic_check_busy;
  logic                                          dc_enable;
  logic                                          dc_invalidate;
  logic                                          prefetch_enable;
  logic                                          dc_clean_all;
  logic                                          dc_flush_all;
  logic                                          dc_maint_busy;
  logic                                          dc_scrub_enable;
  logic         [           15:0]                dc_scrub_period;
  logic         [           31:0]                voter_count;

  // Interrupts and time
  logic         [   NumHarts-1:0]                cmp_bus_err;
  logic                                          cc_bus_err;
  hart_irq_t                                     cc_irq;
  hart_irq_t    [   NumHarts-1:0]                cmp_irq;
  logic         [           63:0]                mtime;

  // Error injection controls (index idscp_pkg::Inj*) and done pulses
  inj_ctrl_t    [     NumInj-1:0]                inj;
  logic         [     NumInj-1:0]                inj_done;
  // The recovery unit's: [h][InjRcvLog] the log, [h][InjRcvCkpt] the checkpoint file,
  // [h][InjRcvCsr] the checkpoint CSR words of compute hart h + 1
  inj_ctrl_t    [   NumHarts-1:0][NumInjRcv-1:0] rcv_inj;
  logic         [   NumHarts-1:0][NumInjRcv-1:0] rcv_inj_done;

  // Error events
  err_event_t                                    err_cc_voter;
  err_event_t                                    err_cmp_fw;
  err_event_t                                    err_ic;
  err_event_t                                    err_dc;
  err_event_t                                    err_dc_upd;
  err_event_t                                    err_rf;
  err_event_t                                    err_itcm;
  err_event_t                                    err_dtcm0;
  err_event_t                                    err_dtcm1;
  err_event_t                                    err_scrub;
  err_event_t                                    err_tcm_fw;
  err_event_t                                    err_axim;
  err_event_t                                    err_axis;

  // Performance-monitor events from the TCM subsystem, the context queue and the error ports
  // (registered at their units), per hart: index 0 the control core, h the compute hart h
  logic         [     NumHarts:0]                hpm_fetch_loss;
  logic         [     NumHarts:0]                hpm_data_loss;
  logic         [   NumHarts-1:0]                hpm_fp_wait;
  hpm_ext_t                                      cc_hpm_ext;
  hpm_ext_t     [   NumHarts-1:0]                cmp_hpm_ext;

  // Memory self-test: broadcast request, responses per array, busy, register ports
  mbist_req_t                                    mbist_req;
  mbist_rsp_t   [   NumMbist-1:0]                cmp_mbist_rsp;
  mbist_rsp_t   [            2:0]                tcm_mbist_rsp;
  mbist_rsp_t                                    trace_mbist_rsp;
  logic                                          mbist_cc_hold;
  logic         [            7:0]                mbist_reg_addr;
  logic                                          mbist_reg_wr;
  word_t                                         mbist_reg_wdata;
  logic         [            3:0]                mbist_reg_strb;
  word_t                                         mbist_reg_rdata;
  logic                                          mbist_reg_hit;
  logic                                          mbist_rb_req_valid;
  logic                                          mbist_rb_req_ready;
  rb_req_t                                       mbist_rb_req;
  logic                                          mbist_rb_rsp_valid;
  rb_rsp_t                                       mbist_rb_rsp;

  // ------------------------------- control core ---------------------------------------------
  // The boot-hold strap holds the control core until the SoC writes BOOT_CTRL.release; a
  // memory self-test holds it too.
  assign cc_fetch_enable = (!boot_hold_i || boot_release) && !mbist_cc_hold;

  idscp_cc_core #(
      .Cfg(Cfg)
  ) u_cc (
      .clk_i           (clk_core_i),
      .rst_ni          (rst_n),
      .boot_addr_i     (boot_addr_i),
      .fetch_enable_i  (cc_fetch_enable),
      .itcm_req_valid_o(cci_req_valid),
      .itcm_req_ready_i(cci_req_ready),
      .itcm_req_o      (cci_req),
      .itcm_rsp_valid_i(cci_rsp_valid),
      .itcm_rsp_i      (cci_rsp),
      .itcm_raw_valid_i(cci_raw_valid),
      .itcm_raw_rdata_i(cci_raw_rdata),
      .itcm_raw_syn_i  (cci_raw_syn),
      .imem_req_valid_o(mem_req_valid[MEM_SRC_CC_I]),
      .imem_req_ready_i(mem_req_ready[MEM_SRC_CC_I]),
      .imem_req_o      (mem_req[MEM_SRC_CC_I]),
      .imem_rsp_valid_i(mem_rsp_valid[MEM_SRC_CC_I]),
      .imem_rsp_i      (mem_rsp[MEM_SRC_CC_I]),
      .dtcm_req_valid_o(ccd_req_valid),
      .dtcm_req_ready_i(ccd_req_ready),
      .dtcm_req_o      (ccd_req),
      .dtcm_rsp_valid_i(ccd_rsp_valid),
      .dtcm_rsp_i      (ccd_rsp),
      .dtcm_raw_valid_i(ccd_raw_valid),
      .dtcm_raw_rdata_i(ccd_raw_rdata),
      .dtcm_raw_syn_i  (ccd_raw_syn),
      .dmem_req_valid_o(mem_req_valid[MEM_SRC_CC_D]),
      .dmem_req_ready_i(mem_req_ready[MEM_SRC_CC_D]),
      .dmem_req_o      (mem_req[MEM_SRC_CC_D]),
      .dmem_rsp_valid_i(mem_rsp_valid[MEM_SRC_CC_D]),
      .dmem_rsp_i      (mem_rsp[MEM_SRC_CC_D]),
      .rbs_req_valid_o (cc_rbs_req_valid),
      .rbs_req_ready_i (cc_rbs_req_ready),
      .rbs_req_o       (cc_rbs_req),
      .rbs_rsp_valid_i (cc_rbs_rsp_valid),
      .rbs_rsp_i       (cc_rbs_rsp),
      .rbp_req_valid_o (cc_rbp_req_valid),
      .rbp_req_ready_i (cc_rbp_req_ready),
      .rbp_req_o       (cc_rbp_req),
      .rbp_rsp_valid_i (cc_rbp_rsp_valid),
      .rbp_rsp_i       (cc_rbp_rsp),
      .irq_i           (cc_irq),
      .mtime_i         (mtime),
      .dbg_req_i       (cc_dbg_req),
      .dbg_rsp_o       (cc_dbg_rsp),
      .dbg_trig_i      (cc_dbg_trig),
      .retire_o        (cc_retire_o),
      .bus_err_o       (cc_bus_err),
      .err_o           (err_cc_voter),
      .voter_count_o   (voter_count),
      .hpm_ext_i       (cc_hpm_ext)
  );

  // ------------------------------- performance-monitor events -------------------------------
  // Corrected errors seen by a hart: corrected events carrying its hart id on the TCM, cache and
  // store-update ports, and the control core's own voter events. No logic without Cfg.zihpm.
  if (Cfg.zihpm) begin : gen_hpm_ext
    err_event_t [HpmCorrSrcs-1:0] corr_src;

    assign corr_src = {err_cc_voter, err_dc_upd, err_dc, err_ic, err_dtcm1, err_dtcm0, err_itcm};

    always_comb begin
      cc_hpm_ext = '0;
      cc_hpm_ext.tcm_fetch_loss = hpm_fetch_loss[0];
      cc_hpm_ext.tcm_data_loss = hpm_data_loss[0];
      cc_hpm_ext.corrected = hpm_corrected(corr_src, CtrlHartId);
      for (int unsigned h = 0; h < NumHarts; h++) begin
        cmp_hpm_ext[h] = '0;
        cmp_hpm_ext[h].tcm_fetch_loss = hpm_fetch_loss[h+1];
        cmp_hpm_ext[h].tcm_data_loss = hpm_data_loss[h+1];
        cmp_hpm_ext[h].fp_wait = hpm_fp_wait[h];
        cmp_hpm_ext[h].corrected = hpm_corrected(corr_src, hart_id_t'(h + 1));
      end
    end
  end else begin : gen_no_hpm_ext
    assign cc_hpm_ext  = '0;
    assign cmp_hpm_ext = '0;
    logic unused_hpm;
    assign unused_hpm = ^{hpm_fetch_loss, hpm_data_loss, hpm_fp_wait};
  end

  // ------------------------------- compute core ---------------------------------------------
  idscp_cmp_core #(
      .Cfg(Cfg)
  ) u_cmp (
      .clk_i             (clk_core_i),
      .rst_ni            (rst_n),
      .test_en_i         (test_en_i),
      .rc_ctrl_i         (rc_ctrl),
      .rc_status_o       (rc_status),
      .irq_i             (cmp_irq),
      .mtime_i           (mtime),
      .bus_err_o         (cmp_bus_err),
      .dbg_req_i         (cmp_dbg_req),
      .dbg_rsp_o         (cmp_dbg_rsp),
      .dbg_trig_i        (cmp_dbg_trig),
      .retire_o          (cmp_retire_o),
      .err_ic_o          (err_ic),
      .err_dc_o          (err_dc),
      .err_rf_o          (err_rf),
      .err_fw_o          (err_cmp_fw),
      .ic_data_inj_i     (inj[InjIcData]),
      .ic_tag_inj_i      (inj[InjIcTag]),
      .dc_data_inj_i     (inj[InjDcData]),
      .dc_tag_inj_i      (inj[InjDcTag]),
      .rf_inj_i          (inj[InjCmpRfBase+NumHarts-1:InjCmpRfBase]),
      .ic_data_inj_done_o(inj_done[InjIcData]),
      .ic_tag_inj_done_o (inj_done[InjIcTag]),
      .dc_data_inj_done_o(inj_done[InjDcData]),
      .dc_tag_inj_done_o (inj_done[InjDcTag]),
      .rf_inj_done_o     (inj_done[InjCmpRfBase+NumHarts-1:InjCmpRfBase]),
      .rcv_inj_i         (rcv_inj),
      .rcv_inj_done_o    (rcv_inj_done),
      .err_dc_upd_o      (err_dc_upd),
      .ctq_peek_i        (ctq_peek),
      .ctq_pop_valid_o   (ctq_pop_valid),
      .ctq_pop_hart_o    (ctq_pop_hart),
      .resv_clear_o      (trap_resv_clear),
      .seg_attr_i        (seg_attr),
      .fw_window_i       (fw_window),
      .ic_enable_i       (ic_enable),
      .ic_invalidate_i   (ic_invalidate),
      .ic_check_i        (ic_check),
      .ic_check_busy_o   (ic_check_busy),
      .dc_enable_i       (dc_enable),
      .dc_invalidate_i   (dc_invalidate),
      .prefetch_enable_i (prefetch_enable),
      .dc_clean_all_i    (dc_clean_all),
      .dc_flush_all_i    (dc_flush_all),
      .dc_maint_busy_o   (dc_maint_busy),
      .dc_scrub_enable_i (dc_scrub_enable),
      .dc_scrub_period_i (dc_scrub_period),
      .tcmi_req_valid_o  (cmpi_req_valid),
      .tcmi_req_ready_i  (cmpi_req_ready),
      .tcmi_req_o        (cmpi_req),
      .tcmi_rsp_valid_i  (cmpi_rsp_valid),
      .tcmi_rsp_i        (cmpi_rsp),
      .tcmd_req_valid_o  (cmpd_req_valid),
      .tcmd_req_ready_i  (cmpd_req_ready),
      .tcmd_req_o        (cmpd_req),
      .tcmd_rsp_valid_i  (cmpd_rsp_valid),
      .tcmd_rsp_i        (cmpd_rsp),
      .icm_req_valid_o   (mem_req_valid[MEM_SRC_IC]),
      .icm_req_ready_i   (mem_req_ready[MEM_SRC_IC]),
      .icm_req_o         (mem_req[MEM_SRC_IC]),
      .icm_rsp_valid_i   (mem_rsp_valid[MEM_SRC_IC]),
      .icm_rsp_i         (mem_rsp[MEM_SRC_IC]),
      .fill_req_valid_o  (mem_req_valid[MEM_SRC_DC]),
      .fill_req_ready_i  (mem_req_ready[MEM_SRC_DC]),
      .fill_req_o        (mem_req[MEM_SRC_DC]),
      .fill_rsp_valid_i  (mem_rsp_valid[MEM_SRC_DC]),
      .fill_rsp_i        (mem_rsp[MEM_SRC_DC]),
      .sb_req_valid_o    (mem_req_valid[MEM_SRC_SB]),
      .sb_req_ready_i    (mem_req_ready[MEM_SRC_SB]),
      .sb_req_o          (mem_req[MEM_SRC_SB]),
      .sb_rsp_valid_i    (mem_rsp_valid[MEM_SRC_SB]),
      .sb_rsp_i          (mem_rsp[MEM_SRC_SB]),
      .unc_req_valid_o   (mem_req_valid[MEM_SRC_UNC]),
      .unc_req_ready_i   (mem_req_ready[MEM_SRC_UNC]),
      .unc_req_o         (mem_req[MEM_SRC_UNC]),
      .unc_rsp_valid_i   (mem_rsp_valid[MEM_SRC_UNC]),
      .unc_rsp_i         (mem_rsp[MEM_SRC_UNC]),
      .rb_req_valid_o    (cmp_rb_req_valid),
      .rb_req_ready_i    (cmp_rb_req_ready),
      .rb_req_o          (cmp_rb_req),
      .rb_rsp_valid_i    (cmp_rb_rsp_valid),
      .rb_rsp_i          (cmp_rb_rsp),
      .fp_req_valid_o    (fp_req_valid),
      .fp_req_ready_i    (fp_req_ready),
      .fp_req_o          (fp_req),
      .fp_rsp_valid_i    (fp_rsp_valid),
      .fp_rsp_i          (fp_rsp),
      .reg_req_valid_i   (cmpreg_req_valid),
      .reg_req_ready_o   (cmpreg_req_ready),
      .reg_req_i         (cmpreg_req),
      .reg_rsp_valid_o   (cmpreg_rsp_valid),
      .reg_rsp_o         (cmpreg_rsp),
      .hpm_ext_i         (cmp_hpm_ext),
      .wdt_timeout_i     (wdt_timeout),
      .bist_req_i        (mbist_req),
      .bist_rsp_o        (cmp_mbist_rsp)
  );

  // Injection controls of the recovery unit's arrays: INJ[inj_rcv_log_base + h],
  // INJ[inj_rcv_ckpt_base + h] and INJ[inj_rcv_csr_base + h] (Cfg.recovery; without it none
  // exists).
  if (Cfg.recovery) begin : g_rcv_inj
    for (genvar h = 0; h < NumHarts; h++) begin : g_hart
      assign rcv_inj[h][InjRcvLog] = inj[inj_rcv_log_base(Cfg)+h];
      assign rcv_inj[h][InjRcvCkpt] = inj[inj_rcv_ckpt_base(Cfg)+h];
      assign rcv_inj[h][InjRcvCsr] = inj[inj_rcv_csr_base(Cfg)+h];
      assign inj_done[inj_rcv_log_base(Cfg)+h] = rcv_inj_done[h][InjRcvLog];
      assign inj_done[inj_rcv_ckpt_base(Cfg)+h] = rcv_inj_done[h][InjRcvCkpt];
      assign inj_done[inj_rcv_csr_base(Cfg)+h] = rcv_inj_done[h][InjRcvCsr];
    end
  end else begin : g_no_rcv_inj
    assign rcv_inj = '0;
    logic unused_rcv_inj_done;
    assign unused_rcv_inj_done = ^rcv_inj_done;
  end

  // ------------------------------- TCM subsystem --------------------------------------------
  idscp_tcm_port_mux #(
      .NumPorts(NumExtTcm)
  ) u_ext_tcm_mux (
      .clk_i          (clk_core_i),
      .rst_ni         (rst_n),
      .req_valid_i    (ext_mux_req_valid),
      .req_ready_o    (ext_mux_req_ready),
      .req_i          (ext_mux_req),
      .rsp_valid_o    (ext_mux_rsp_valid),
      .rsp_o          (ext_mux_rsp),
      .out_req_valid_o(ext_req_valid),
      .out_req_ready_i(ext_req_ready),
      .out_req_o      (ext_req),
      .out_rsp_valid_i(ext_rsp_valid),
      .out_rsp_i      (ext_rsp)
  );

  // A reservation is cleared by a restart (run controller) or a trap of its hart.
  assign resv_clear = rc_resv_clear | trap_resv_clear;

  idscp_tcm_top #(
      .Cfg(Cfg)
  ) u_tcm (
      .clk_i           (clk_core_i),
      .rst_ni          (rst_n),
      .cci_req_valid_i (cci_req_valid),
      .cci_req_ready_o (cci_req_ready),
      .cci_req_i       (cci_req),
      .cci_rsp_valid_o (cci_rsp_valid),
      .cci_rsp_o       (cci_rsp),
      .cci_raw_valid_o (cci_raw_valid),
      .cci_raw_rdata_o (cci_raw_rdata),
      .cci_raw_syn_o   (cci_raw_syn),
      .ccd_req_valid_i (ccd_req_valid),
      .ccd_req_ready_o (ccd_req_ready),
      .ccd_req_i       (ccd_req),
      .ccd_rsp_valid_o (ccd_rsp_valid),
      .ccd_rsp_o       (ccd_rsp),
      .ccd_raw_valid_o (ccd_raw_valid),
      .ccd_raw_rdata_o (ccd_raw_rdata),
      .ccd_raw_syn_o   (ccd_raw_syn),
      .ext_req_valid_i (ext_req_valid),
      .ext_req_ready_o (ext_req_ready),
      .ext_req_i       (ext_req),
      .ext_rsp_valid_o (ext_rsp_valid),
      .ext_rsp_o       (ext_rsp),
      .cmpi_req_valid_i(cmpi_req_valid),
      .cmpi_req_ready_o(cmpi_req_ready),
      .cmpi_req_i      (cmpi_req),
      .cmpi_rsp_valid_o(cmpi_rsp_valid),
      .cmpi_rsp_o      (cmpi_rsp),
      .cmpd_req_valid_i(cmpd_req_valid),
      .cmpd_req_ready_o(cmpd_req_ready),
      .cmpd_req_i      (cmpd_req),
      .cmpd_rsp_valid_o(cmpd_rsp_valid),
      .cmpd_rsp_o      (cmpd_rsp),
      .rb_req_valid_i  (tcmcfg_req_valid),
      .rb_req_ready_o  (tcmcfg_req_ready),
      .rb_req_i        (tcmcfg_req),
      .rb_rsp_valid_o  (tcmcfg_rsp_valid),
      .rb_rsp_o        (tcmcfg_rsp),
      .fw_window_o     (fw_window),
      .init_done_o     (tcm_init_done),
      .resv_clear_i    (resv_clear),
      .err_itcm_o      (err_itcm),
      .err_dtcm0_o     (err_dtcm0),
      .err_dtcm1_o     (err_dtcm1),
      .err_scrub_o     (err_scrub),
      .err_fw_o        (err_tcm_fw),
      .inj_i           (inj[InjDtcm1:InjItcm]),
      .inj_done_o      (inj_done[InjDtcm1:InjItcm]),
      .hpm_fetch_loss_o(hpm_fetch_loss),
      .hpm_data_loss_o (hpm_data_loss),
      .bist_req_i      (mbist_req),
      .bist_rsp_o      (tcm_mbist_rsp)
  );

  // ------------------------------- AXI manager ----------------------------------------------
  idscp_axim_top #(
      .Cfg(Cfg)
  ) u_axim (
      .clk_i         (clk_core_i),
      .rst_ni        (rst_n),
      .req_valid_i   (mem_req_valid),
      .req_ready_o   (mem_req_ready),
      .req_i         (mem_req),
      .rsp_valid_o   (mem_rsp_valid),
      .rsp_o         (mem_rsp),
      .rb_req_valid_i(segment_req_valid),
      .rb_req_ready_o(segment_req_ready),
      .rb_req_i      (segment_req),
      .rb_rsp_valid_o(segment_rsp_valid),
      .rb_rsp_o      (segment_rsp),
      .seg_attr_o    (seg_attr),
      .m_aw_valid_o  (m_aw_valid_o),
      .m_aw_ready_i  (m_aw_ready_i),
      .m_aw_o        (m_aw_o),
      .m_w_valid_o   (m_w_valid_o),
      .m_w_ready_i   (m_w_ready_i),
      .m_w_o         (m_w_o),
      .m_b_valid_i   (m_b_valid_i),
      .m_b_ready_o   (m_b_ready_o),
      .m_b_i         (m_b_i),
      .m_ar_valid_o  (m_ar_valid_o),
      .m_ar_ready_i  (m_ar_ready_i),
      .m_ar_o        (m_ar_o),
      .m_r_valid_i   (m_r_valid_i),
      .m_r_ready_o   (m_r_ready_o),
      .m_r_i         (m_r_i),
      .err_o         (err_axim)
  );

  // ------------------------------- AXI subordinate ------------------------------------------
  idscp_axis_top #(
      .Cfg(Cfg)
  ) u_axis (
      .clk_i           (clk_core_i),
      .rst_ni          (rst_n),
      .s_aw_valid_i    (s_aw_valid_i),
      .s_aw_ready_o    (s_aw_ready_o),
      .s_aw_i          (s_aw_i),
      .s_w_valid_i     (s_w_valid_i),
      .s_w_ready_o     (s_w_ready_o),
      .s_w_i           (s_w_i),
      .s_b_valid_o     (s_b_valid_o),
      .s_b_ready_i     (s_b_ready_i),
      .s_b_o           (s_b_o),
      .s_ar_valid_i    (s_ar_valid_i),
      .s_ar_ready_o    (s_ar_ready_o),
      .s_ar_i          (s_ar_i),
      .s_r_valid_o     (s_r_valid_o),
      .s_r_ready_i     (s_r_ready_i),
      .s_r_o           (s_r_o),
      .tcmw_req_valid_o(ext_mux_req_valid[ExtTcmAxisW]),
      .tcmw_req_ready_i(ext_mux_req_ready[ExtTcmAxisW]),
      .tcmw_req_o      (ext_mux_req[ExtTcmAxisW]),
      .tcmw_rsp_valid_i(ext_mux_rsp_valid[ExtTcmAxisW]),
      .tcmw_rsp_i      (ext_mux_rsp),
      .tcmr_req_valid_o(ext_mux_req_valid[ExtTcmAxisR]),
      .tcmr_req_ready_i(ext_mux_req_ready[ExtTcmAxisR]),
      .tcmr_req_o      (ext_mux_req[ExtTcmAxisR]),
      .tcmr_rsp_valid_i(ext_mux_rsp_valid[ExtTcmAxisR]),
      .tcmr_rsp_i      (ext_mux_rsp),
      .rbw_req_valid_o (extw_req_valid),
      .rbw_req_ready_i (extw_req_ready),
      .rbw_req_o       (extw_req),
      .rbw_rsp_valid_i (extw_rsp_valid),
      .rbw_rsp_i       (extw_rsp),
      .rbr_req_valid_o (extr_req_valid),
      .rbr_req_ready_i (extr_req_ready),
      .rbr_req_o       (extr_req),
      .rbr_rsp_valid_i (extr_rsp_valid),
      .rbr_rsp_i       (extr_rsp),
      .boot_hold_i     (boot_hold_i),
      .boot_release_o  (boot_release),
      .err_o           (err_axis)
  );

  // ------------------------------- debug module ---------------------------------------------
  logic         [       6:0]                  trace_reg_addr;
  logic                                       trace_reg_wr;
  word_t                                      trace_reg_wdata;
  logic         [       3:0]                  trace_reg_strb;
  word_t                                      trace_reg_rdata;
  logic                                       trace_reg_hit;
  dbg_trigger_t [NumHarts:0][NumTriggers-1:0] trace_trig;

  for (genvar h = 0; h < NumHarts; h++) begin : gen_hart_restart
    assign hart_restart[h] = rc_ctrl[h].restart;
  end

  idscp_dm_top #(
      .Cfg(Cfg)
  ) u_dm (
      .clk_i            (clk_core_i),
      .rst_ni           (rst_n),
      .test_en_i        (test_en_i),
      .psel_i           (apb_psel_i),
      .penable_i        (apb_penable_i),
      .pwrite_i         (apb_pwrite_i),
      .paddr_i          (apb_paddr_i),
      .pwdata_i         (apb_pwdata_i),
      .pstrb_i          (apb_pstrb_i),
      .pready_o         (apb_pready_o),
      .prdata_o         (apb_prdata_o),
      .pslverr_o        (apb_pslverr_o),
      .cc_dbg_req_o     (cc_dbg_req),
      .cc_dbg_rsp_i     (cc_dbg_rsp),
      .cmp_dbg_req_o    (cmp_dbg_req),
      .cmp_dbg_rsp_i    (cmp_dbg_rsp),
      .cc_trig_o        (cc_dbg_trig),
      .cmp_trig_o       (cmp_dbg_trig),
      .hart_restart_i   (hart_restart),
      .rb_req_valid_o   (dbg_rb_req_valid),
      .rb_req_ready_i   (dbg_rb_req_ready),
      .rb_req_o         (dbg_rb_req),
      .rb_rsp_valid_i   (dbg_rb_rsp_valid),
      .rb_rsp_i         (dbg_rb_rsp),
      .tcm_req_valid_o  (ext_mux_req_valid[ExtTcmDbg]),
      .tcm_req_ready_i  (ext_mux_req_ready[ExtTcmDbg]),
      .tcm_req_o        (ext_mux_req[ExtTcmDbg]),
      .tcm_rsp_valid_i  (ext_mux_rsp_valid[ExtTcmDbg]),
      .tcm_rsp_i        (ext_mux_rsp),
      .mem_req_valid_o  (mem_req_valid[MEM_SRC_DBG]),
      .mem_req_ready_i  (mem_req_ready[MEM_SRC_DBG]),
      .mem_req_o        (mem_req[MEM_SRC_DBG]),
      .mem_rsp_valid_i  (mem_rsp_valid[MEM_SRC_DBG]),
      .mem_rsp_i        (mem_rsp[MEM_SRC_DBG]),
      .trace_reg_addr_o (trace_reg_addr),
      .trace_reg_wr_o   (trace_reg_wr),
      .trace_reg_wdata_o(trace_reg_wdata),
      .trace_reg_strb_o (trace_reg_strb),
      .trace_reg_rdata_i(trace_reg_rdata),
      .trace_reg_hit_i  (trace_reg_hit),
      .trace_trig_o     (trace_trig),
      .mbist_reg_addr_o (mbist_reg_addr),
      .mbist_reg_wr_o   (mbist_reg_wr),
      .mbist_reg_wdata_o(mbist_reg_wdata),
      .mbist_reg_strb_o (mbist_reg_strb),
      .mbist_reg_rdata_i(mbist_reg_rdata),
      .mbist_reg_hit_i  (mbist_reg_hit)
  );

  // ------------------------------- instruction trace ----------------------------------------
  // The encoders read the registered retire records of both cores; the system-memory sink is
  // the AXI manager's trace source. Without Cfg.trace the source is tied off and the debug
  // port's trace window is a hole.
  if (Cfg.trace) begin : gen_trace
    idscp_trace_top #(
        .Cfg(Cfg)
    ) u_trace (
        .clk_i          (clk_core_i),
        .rst_ni         (rst_n),
        .cc_retire_i    (cc_retire_o),
        .cmp_retire_i   (cmp_retire_o),
        .mtime_i        (mtime),
        .trig_i         (trace_trig),
        .reg_addr_i     (trace_reg_addr),
        .reg_wr_i       (trace_reg_wr),
        .reg_wdata_i    (trace_reg_wdata),
        .reg_strb_i     (trace_reg_strb),
        .reg_rdata_o    (trace_reg_rdata),
        .reg_hit_o      (trace_reg_hit),
        .mem_req_valid_o(mem_req_valid[MEM_SRC_TRACE]),
        .mem_req_ready_i(mem_req_ready[MEM_SRC_TRACE]),
        .mem_req_o      (mem_req[MEM_SRC_TRACE]),
        .mem_rsp_valid_i(mem_rsp_valid[MEM_SRC_TRACE]),
        .mem_rsp_i      (mem_rsp[MEM_SRC_TRACE]),
        .bist_req_i     (mbist_req),
        .bist_rsp_o     (trace_mbist_rsp)
    );
  end else begin : gen_no_trace
    assign trace_mbist_rsp = '0;
    logic unused_trace;
    assign unused_trace = ^{trace_reg_addr, trace_reg_wr, trace_reg_wdata, trace_reg_strb,
                            trace_trig, mem_req_ready[MEM_SRC_TRACE],
                            mem_rsp_valid[MEM_SRC_TRACE], mem_rsp[MEM_SRC_TRACE]};
    assign trace_reg_rdata = '0;
    assign trace_reg_hit = 1'b0;
    assign mem_req_valid[MEM_SRC_TRACE] = 1'b0;
    assign mem_req[MEM_SRC_TRACE] = '0;
  end

  // ------------------------------- memory self-test -----------------------------------------
  // One controller for every array; the collars are in the units. A debug-port start is taken
  // only while the control core is held by the boot hold (nothing has run since the reset).
  if (Cfg.mbist) begin : gen_mbist
    mbist_rsp_t [NumMbist-1:0] mbist_rsp;

    always_comb begin
      mbist_rsp = cmp_mbist_rsp;
      mbist_rsp[idscp_mbist_pkg::MB_ITCM] = tcm_mbist_rsp[0];
      mbist_rsp[idscp_mbist_pkg::MB_DTCM0] = tcm_mbist_rsp[1];
      mbist_rsp[idscp_mbist_pkg::MB_DTCM1] = tcm_mbist_rsp[2];
      mbist_rsp[idscp_mbist_pkg::MB_TRACE] = trace_mbist_rsp;
    end

    idscp_mbist_ctrl #(
        .Cfg(Cfg)
    ) u_mbist (
        .clk_i         (clk_core_i),
        .rst_ni        (rst_n),
        .strap_i       (mbist_strap_i),
        .hold_ok_i     (boot_hold_i && !boot_release),
        .bist_req_o    (mbist_req),
        .bist_rsp_i    (mbist_rsp),
        .cc_hold_o     (mbist_cc_hold),
        .dbg_addr_i    (mbist_reg_addr),
        .dbg_wr_i      (mbist_reg_wr),
        .dbg_wdata_i   (mbist_reg_wdata),
        .dbg_strb_i    (mbist_reg_strb),
        .dbg_rdata_o   (mbist_reg_rdata),
        .dbg_hit_o     (mbist_reg_hit),
        .rb_req_valid_i(mbist_rb_req_valid),
        .rb_req_ready_o(mbist_rb_req_ready),
        .rb_req_i      (mbist_rb_req),
        .rb_rsp_valid_o(mbist_rb_rsp_valid),
        .rb_rsp_o      (mbist_rb_rsp)
    );
  end else begin : gen_no_mbist
    // Without the feature the collars are wires, the window and the block are holes.
    logic unused_mbist;
    assign unused_mbist = ^{mbist_strap_i, cmp_mbist_rsp, tcm_mbist_rsp, trace_mbist_rsp,
                            mbist_reg_addr, mbist_reg_wr, mbist_reg_wdata, mbist_reg_strb,
                            mbist_rb_req_valid, mbist_rb_req};
    assign mbist_req = '0;
    assign mbist_cc_hold = 1'b0;
    assign mbist_reg_rdata = '0;
    assign mbist_reg_hit = 1'b0;
    assign mbist_rb_req_ready = 1'b1;
    assign mbist_rb_rsp_valid = 1'b0;
    assign mbist_rb_rsp = '0;
  end

  // ------------------------------- register blocks, interrupts, errors ----------------------
  idscp_periph #(
      .Cfg(Cfg)
  ) u_periph (
      .clk_core_i         (clk_core_i),
      .rst_core_ni        (rst_n),
      .clk_aon_i          (clk_aon_i),
      .rst_aon_ni         (rst_aon_n),
      .test_en_i          (test_en_i),
      .cc_req_valid_i     (cc_rbs_req_valid),
      .cc_req_ready_o     (cc_rbs_req_ready),
      .cc_req_i           (cc_rbs_req),
      .cc_rsp_valid_o     (cc_rbs_rsp_valid),
      .cc_rsp_o           (cc_rbs_rsp),
      .ccp_req_valid_i    (cc_rbp_req_valid),
      .ccp_req_ready_o    (cc_rbp_req_ready),
      .ccp_req_i          (cc_rbp_req),
      .ccp_rsp_valid_o    (cc_rbp_rsp_valid),
      .ccp_rsp_o          (cc_rbp_rsp),
      .cmp_req_valid_i    (cmp_rb_req_valid),
      .cmp_req_ready_o    (cmp_rb_req_ready),
      .cmp_req_i          (cmp_rb_req),
      .cmp_rsp_valid_o    (cmp_rb_rsp_valid),
      .cmp_rsp_o          (cmp_rb_rsp),
      .extw_req_valid_i   (extw_req_valid),
      .extw_req_ready_o   (extw_req_ready),
      .extw_req_i         (extw_req),
      .extw_rsp_valid_o   (extw_rsp_valid),
      .extw_rsp_o         (extw_rsp),
      .extr_req_valid_i   (extr_req_valid),
      .extr_req_ready_o   (extr_req_ready),
      .extr_req_i         (extr_req),
      .extr_rsp_valid_o   (extr_rsp_valid),
      .extr_rsp_o         (extr_rsp),
      .dbg_req_valid_i    (dbg_rb_req_valid),
      .dbg_req_ready_o    (dbg_rb_req_ready),
      .dbg_req_i          (dbg_rb_req),
      .dbg_rsp_valid_o    (dbg_rb_rsp_valid),
      .dbg_rsp_o          (dbg_rb_rsp),
      .tcmcfg_req_valid_o (tcmcfg_req_valid),
      .tcmcfg_req_ready_i (tcmcfg_req_ready),
      .tcmcfg_req_o       (tcmcfg_req),
      .tcmcfg_rsp_valid_i (tcmcfg_rsp_valid),
      .tcmcfg_rsp_i       (tcmcfg_rsp),
      .segment_req_valid_o(segment_req_valid),
      .segment_req_ready_i(segment_req_ready),
      .segment_req_o      (segment_req),
      .segment_rsp_valid_i(segment_rsp_valid),
      .segment_rsp_i      (segment_rsp),
      .cmpreg_req_valid_o (cmpreg_req_valid),
      .cmpreg_req_ready_i (cmpreg_req_ready),
      .cmpreg_req_o       (cmpreg_req),
      .cmpreg_rsp_valid_i (cmpreg_rsp_valid),
      .cmpreg_rsp_i       (cmpreg_rsp),
      .mbist_req_valid_o  (mbist_rb_req_valid),
      .mbist_req_ready_i  (mbist_rb_req_ready),
      .mbist_req_o        (mbist_rb_req),
      .mbist_rsp_valid_i  (mbist_rb_rsp_valid),
      .mbist_rsp_i        (mbist_rb_rsp),
      .rc_ctrl_o          (rc_ctrl),
      .wdt_timeout_o      (wdt_timeout),
      .rc_status_i        (rc_status),
      .rc_resv_clear_o    (rc_resv_clear),
      .ctq_peek_o         (ctq_peek),
      .ctq_pop_valid_i    (ctq_pop_valid),
      .ctq_pop_hart_i     (ctq_pop_hart),
      .fp_req_valid_i     (fp_req_valid),
      .fp_req_ready_o     (fp_req_ready),
      .fp_req_i           (fp_req),
      .fp_rsp_valid_o     (fp_rsp_valid),
      .fp_rsp_o           (fp_rsp),
      .fp_wait_o          (hpm_fp_wait),
      .inj_o              (inj),
      .inj_done_i         (inj_done),
      .err_itcm_i         (err_itcm),
      .err_dtcm0_i        (err_dtcm0),
      .err_dtcm1_i        (err_dtcm1),
      .err_scrub_i        (err_scrub),
      .err_tcm_fw_i       (err_tcm_fw),
      .err_ic_i           (err_ic),
      .err_dc_i           (err_dc),
      .err_dc_upd_i       (err_dc_upd),
      .err_cmp_fw_i       (err_cmp_fw),
      .err_rf_i           (err_rf),
      .err_cc_voter_i     (err_cc_voter),
      .err_axim_i         (err_axim),
      .err_axis_i         (err_axis),
      .tcm_init_done_i    (tcm_init_done),
      .voter_count_i      (voter_count),
      .ic_enable_o        (ic_enable),
      .ic_invalidate_o    (ic_invalidate),
      .ic_check_o         (ic_check),
      .ic_check_busy_i    (ic_check_busy),
      .dc_enable_o        (dc_enable),
      .prefetch_enable_o  (prefetch_enable),
      .dc_invalidate_o    (dc_invalidate),
      .dc_clean_all_o     (dc_clean_all),
      .dc_flush_all_o     (dc_flush_all),
      .dc_maint_busy_i    (dc_maint_busy),
      .dc_scrub_enable_o  (dc_scrub_enable),
      .dc_scrub_period_o  (dc_scrub_period),
      .irq_i              (irq_i),
      .cc_bus_err_i       (cc_bus_err),
      .cmp_bus_err_i      (cmp_bus_err),
      .cc_irq_o           (cc_irq),
      .cmp_irq_o          (cmp_irq),
      .mtime_o            (mtime),
      .err_uncorrected_o  (err_uncorrected_o),
      .err_fatal_o        (err_fatal_o),
      .wdt_reset_req_o    (wdt_reset_req_o)
  );

endmodule
