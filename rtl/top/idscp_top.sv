// idscp_top: the Idaho-SCP system control core complex.
// Control core (hart 0, triplicated), compute core (harts 1..N), TCM subsystem, AXI4 manager and
// subordinate, register bus fabric and the hart run controller. Configuration from one parameter
// of type idscp_cfg_pkg::cfg_t. Clocks clk_core_i (400 MHz) and clk_aon_i (100 MHz, always-on
// domain), asynchronous to each other; resets are active low, asserted asynchronously and
// released through idscp_reset_sync. Register blocks whose units are not part of this build
// answer every access with a register-bus error (idscp_rb_stub); the APB debug port answers every
// access with PSLVERR. The boot-hold strap keeps the control core from fetching until the SoC
// sets BOOT_CTRL.release through the AXI subordinate.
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
    // Watchdog system-reset request (clk_aon domain)
    output logic                                          wdt_reset_req_o,
    // Retire records (for trace and testbenches)
    output idscp_pkg::retire_t                            cc_retire_o,
    output idscp_pkg::retire_t                            cmp_retire_o
);

  import idscp_pkg::*;

  localparam int unsigned NumHarts = Cfg.num_cmp_harts;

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
  logic cci_req_valid, cci_req_ready, cci_rsp_valid;
  tcm_req_t cci_req;
  tcm_rsp_t cci_rsp;
  logic ccd_req_valid, ccd_req_ready, ccd_rsp_valid;
  tcm_req_t ccd_req;
  tcm_rsp_t ccd_rsp;
  logic cmpi_req_valid, cmpi_req_ready, cmpi_rsp_valid;
  tcm_req_t cmpi_req;
  tcm_rsp_t cmpi_rsp;
  logic cmpd_req_valid, cmpd_req_ready, cmpd_rsp_valid;
  tcm_req_t cmpd_req;
  tcm_rsp_t cmpd_rsp;
  logic ext_req_valid, ext_req_ready, ext_rsp_valid;
  tcm_req_t ext_req;
  tcm_rsp_t ext_rsp;
  // AXI subordinate TCM ports, merged into the ext port (write channel first in the index)
  localparam int unsigned NumExtTcm = 2;
  logic [NumExtTcm-1:0] axs_tcm_req_valid, axs_tcm_req_ready, axs_tcm_rsp_valid;
  tcm_req_t [NumExtTcm-1:0] axs_tcm_req;
  tcm_rsp_t axs_tcm_rsp;

  // Memory ports into the AXI manager, indexed by mem_src_e
  logic [NumMemSrcs-1:0] mem_req_valid, mem_req_ready, mem_rsp_valid;
  mem_req_t [NumMemSrcs-1:0] mem_req;
  mem_rsp_t [NumMemSrcs-1:0] mem_rsp;

  // Register bus: requesters
  logic cc_rbs_req_valid, cc_rbs_req_ready, cc_rbs_rsp_valid;
  rb_req_t cc_rbs_req;
  rb_rsp_t cc_rbs_rsp;
  logic cc_rbp_req_valid, cc_rbp_req_ready, cc_rbp_rsp_valid;
  rb_req_t cc_rbp_req;
  rb_rsp_t cc_rbp_rsp;
  logic cmp_rb_req_valid, cmp_rb_req_ready, cmp_rb_rsp_valid;
  rb_req_t cmp_rb_req;
  rb_rsp_t cmp_rb_rsp;
  logic extw_req_valid, extw_req_ready, extw_rsp_valid;
  rb_req_t extw_req;
  rb_rsp_t extw_rsp;
  logic extr_req_valid, extr_req_ready, extr_rsp_valid;
  rb_req_t extr_req;
  rb_rsp_t extr_rsp;

  // Register bus: responders, indexed by block
  typedef enum int unsigned {
    BLK_INTC      = 0,
    BLK_TIMER     = 1,
    BLK_EMU       = 2,
    BLK_STATUS    = 3,
    BLK_HEARTBEAT = 4,
    BLK_RUNCTL    = 5,
    BLK_WDT       = 6,
    BLK_CTQ       = 7,
    BLK_TCMCFG    = 8,
    BLK_SEGMENT   = 9,
    BLK_INJECT    = 10
  } blk_e;
  localparam int unsigned NumBlocks = 11;
  logic [NumBlocks-1:0] blk_req_valid, blk_req_ready, blk_rsp_valid;
  rb_req_t [NumBlocks-1:0] blk_req;
  rb_rsp_t [NumBlocks-1:0] blk_rsp;

  // Debug module side (not part of this build)
  dbg_rsp_t cc_dbg_rsp;
  dbg_rsp_t [NumHarts-1:0] cmp_dbg_rsp;
  logic dbg_rb_req_ready, dbg_rb_rsp_valid;
  rb_rsp_t dbg_rb_rsp;

  // Fast page
  logic fp_req_valid, fp_req_ready, fp_rsp_valid;
  rb_req_t fp_req;
  rb_rsp_t fp_rsp;

  // Run control, configuration, events
  rc_ctrl_t [NumHarts-1:0] rc_ctrl;
  rc_status_t [NumHarts-1:0] rc_status;
  logic [NumHarts-1:0] resv_clear;
  seg_attr_t [NumSegments-1:0] seg_attr;
  fw_window_t fw_window;
  logic tcm_init_done;
  logic boot_release;
  logic cc_fetch_enable;
  logic rc_irq;
  logic [NumHarts-1:0] cmp_bus_err;
  logic [31:0] voter_count;
  hart_irq_t cc_irq;
  hart_irq_t [NumHarts-1:0] cmp_irq;
  logic [63:0] mtime;
  err_event_t
      err_cc, err_cmp_fw, err_ic, err_dc, err_rf, err_itcm, err_dtcm, err_fw, err_axi, err_rc;

  // ------------------------------- control core ---------------------------------------------
  // The boot-hold strap holds the control core until the SoC writes BOOT_CTRL.release.
  assign cc_fetch_enable = !boot_hold_i || boot_release;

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
      .dbg_req_i       ('0),
      .dbg_rsp_o       (cc_dbg_rsp),
      .dbg_trig_i      ('0),
      .retire_o        (cc_retire_o),
      .err_o           (err_cc),
      .voter_count_o   (voter_count)
  );

  // ------------------------------- compute core ---------------------------------------------
  idscp_cmp_core #(
      .Cfg(Cfg)
  ) u_cmp (
      .clk_i            (clk_core_i),
      .rst_ni           (rst_n),
      .rc_ctrl_i        (rc_ctrl),
      .rc_status_o      (rc_status),
      .irq_i            (cmp_irq),
      .mtime_i          (mtime),
      .bus_err_o        (cmp_bus_err),
      .dbg_req_i        ('0),
      .dbg_rsp_o        (cmp_dbg_rsp),
      .dbg_trig_i       ('0),
      .retire_o         (cmp_retire_o),
      .err_ic_o         (err_ic),
      .err_dc_o         (err_dc),
      .err_rf_o         (err_rf),
      .err_fw_o         (err_cmp_fw),
      .rf_inject_i      ('0),
      .seg_attr_i       (seg_attr),
      .fw_window_i      (fw_window),
      .ic_enable_i      (1'b1),
      .ic_invalidate_i  (1'b0),
      .dc_enable_i      (1'b1),
      .dc_invalidate_i  (1'b0),
      .prefetch_enable_i(1'b1),
      .tcmi_req_valid_o (cmpi_req_valid),
      .tcmi_req_ready_i (cmpi_req_ready),
      .tcmi_req_o       (cmpi_req),
      .tcmi_rsp_valid_i (cmpi_rsp_valid),
      .tcmi_rsp_i       (cmpi_rsp),
      .tcmd_req_valid_o (cmpd_req_valid),
      .tcmd_req_ready_i (cmpd_req_ready),
      .tcmd_req_o       (cmpd_req),
      .tcmd_rsp_valid_i (cmpd_rsp_valid),
      .tcmd_rsp_i       (cmpd_rsp),
      .icm_req_valid_o  (mem_req_valid[MEM_SRC_IC]),
      .icm_req_ready_i  (mem_req_ready[MEM_SRC_IC]),
      .icm_req_o        (mem_req[MEM_SRC_IC]),
      .icm_rsp_valid_i  (mem_rsp_valid[MEM_SRC_IC]),
      .icm_rsp_i        (mem_rsp[MEM_SRC_IC]),
      .fill_req_valid_o (mem_req_valid[MEM_SRC_DC]),
      .fill_req_ready_i (mem_req_ready[MEM_SRC_DC]),
      .fill_req_o       (mem_req[MEM_SRC_DC]),
      .fill_rsp_valid_i (mem_rsp_valid[MEM_SRC_DC]),
      .fill_rsp_i       (mem_rsp[MEM_SRC_DC]),
      .sb_req_valid_o   (mem_req_valid[MEM_SRC_SB]),
      .sb_req_ready_i   (mem_req_ready[MEM_SRC_SB]),
      .sb_req_o         (mem_req[MEM_SRC_SB]),
      .sb_rsp_valid_i   (mem_rsp_valid[MEM_SRC_SB]),
      .sb_rsp_i         (mem_rsp[MEM_SRC_SB]),
      .unc_req_valid_o  (mem_req_valid[MEM_SRC_UNC]),
      .unc_req_ready_i  (mem_req_ready[MEM_SRC_UNC]),
      .unc_req_o        (mem_req[MEM_SRC_UNC]),
      .unc_rsp_valid_i  (mem_rsp_valid[MEM_SRC_UNC]),
      .unc_rsp_i        (mem_rsp[MEM_SRC_UNC]),
      .rb_req_valid_o   (cmp_rb_req_valid),
      .rb_req_ready_i   (cmp_rb_req_ready),
      .rb_req_o         (cmp_rb_req),
      .rb_rsp_valid_i   (cmp_rb_rsp_valid),
      .rb_rsp_i         (cmp_rb_rsp),
      .fp_req_valid_o   (fp_req_valid),
      .fp_req_ready_i   (fp_req_ready),
      .fp_req_o         (fp_req),
      .fp_rsp_valid_i   (fp_rsp_valid),
      .fp_rsp_i         (fp_rsp)
  );

  // ------------------------------- TCM subsystem --------------------------------------------
  idscp_tcm_port_mux #(
      .NumPorts(NumExtTcm)
  ) u_ext_tcm_mux (
      .clk_i          (clk_core_i),
      .rst_ni         (rst_n),
      .req_valid_i    (axs_tcm_req_valid),
      .req_ready_o    (axs_tcm_req_ready),
      .req_i          (axs_tcm_req),
      .rsp_valid_o    (axs_tcm_rsp_valid),
      .rsp_o          (axs_tcm_rsp),
      .out_req_valid_o(ext_req_valid),
      .out_req_ready_i(ext_req_ready),
      .out_req_o      (ext_req),
      .out_rsp_valid_i(ext_rsp_valid),
      .out_rsp_i      (ext_rsp)
  );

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
      .ccd_req_valid_i (ccd_req_valid),
      .ccd_req_ready_o (ccd_req_ready),
      .ccd_req_i       (ccd_req),
      .ccd_rsp_valid_o (ccd_rsp_valid),
      .ccd_rsp_o       (ccd_rsp),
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
      .rb_req_valid_i  (blk_req_valid[BLK_TCMCFG]),
      .rb_req_ready_o  (blk_req_ready[BLK_TCMCFG]),
      .rb_req_i        (blk_req[BLK_TCMCFG]),
      .rb_rsp_valid_o  (blk_rsp_valid[BLK_TCMCFG]),
      .rb_rsp_o        (blk_rsp[BLK_TCMCFG]),
      .fw_window_o     (fw_window),
      .init_done_o     (tcm_init_done),
      .resv_clear_i    (resv_clear),
      .err_itcm_o      (err_itcm),
      .err_dtcm_o      (err_dtcm),
      .err_fw_o        (err_fw)
  );

  // ------------------------------- AXI manager ----------------------------------------------
  // The debug system bus is not part of this build: its memory source never requests.
  assign mem_req_valid[MEM_SRC_DBG] = 1'b0;
  assign mem_req[MEM_SRC_DBG] = '0;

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
      .rb_req_valid_i(blk_req_valid[BLK_SEGMENT]),
      .rb_req_ready_o(blk_req_ready[BLK_SEGMENT]),
      .rb_req_i      (blk_req[BLK_SEGMENT]),
      .rb_rsp_valid_o(blk_rsp_valid[BLK_SEGMENT]),
      .rb_rsp_o      (blk_rsp[BLK_SEGMENT]),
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
      .err_o         (err_axi)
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
      .tcmw_req_valid_o(axs_tcm_req_valid[0]),
      .tcmw_req_ready_i(axs_tcm_req_ready[0]),
      .tcmw_req_o      (axs_tcm_req[0]),
      .tcmw_rsp_valid_i(axs_tcm_rsp_valid[0]),
      .tcmw_rsp_i      (axs_tcm_rsp),
      .tcmr_req_valid_o(axs_tcm_req_valid[1]),
      .tcmr_req_ready_i(axs_tcm_req_ready[1]),
      .tcmr_req_o      (axs_tcm_req[1]),
      .tcmr_rsp_valid_i(axs_tcm_rsp_valid[1]),
      .tcmr_rsp_i      (axs_tcm_rsp),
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
      .boot_release_o  (boot_release)
  );

  // ------------------------------- register bus ---------------------------------------------
  idscp_rb_fabric #(
      .Cfg(Cfg)
  ) u_rb (
      .clk_i                (clk_core_i),
      .rst_ni               (rst_n),
      .cc_req_valid_i       (cc_rbs_req_valid),
      .cc_req_ready_o       (cc_rbs_req_ready),
      .cc_req_i             (cc_rbs_req),
      .cc_rsp_valid_o       (cc_rbs_rsp_valid),
      .cc_rsp_o             (cc_rbs_rsp),
      .ccp_req_valid_i      (cc_rbp_req_valid),
      .ccp_req_ready_o      (cc_rbp_req_ready),
      .ccp_req_i            (cc_rbp_req),
      .ccp_rsp_valid_o      (cc_rbp_rsp_valid),
      .ccp_rsp_o            (cc_rbp_rsp),
      .cmp_req_valid_i      (cmp_rb_req_valid),
      .cmp_req_ready_o      (cmp_rb_req_ready),
      .cmp_req_i            (cmp_rb_req),
      .cmp_rsp_valid_o      (cmp_rb_rsp_valid),
      .cmp_rsp_o            (cmp_rb_rsp),
      .extw_req_valid_i     (extw_req_valid),
      .extw_req_ready_o     (extw_req_ready),
      .extw_req_i           (extw_req),
      .extw_rsp_valid_o     (extw_rsp_valid),
      .extw_rsp_o           (extw_rsp),
      .extr_req_valid_i     (extr_req_valid),
      .extr_req_ready_o     (extr_req_ready),
      .extr_req_i           (extr_req),
      .extr_rsp_valid_o     (extr_rsp_valid),
      .extr_rsp_o           (extr_rsp),
      .dbg_req_valid_i      (1'b0),
      .dbg_req_ready_o      (dbg_rb_req_ready),
      .dbg_req_i            ('0),
      .dbg_rsp_valid_o      (dbg_rb_rsp_valid),
      .dbg_rsp_o            (dbg_rb_rsp),
      .intc_req_valid_o     (blk_req_valid[BLK_INTC]),
      .intc_req_ready_i     (blk_req_ready[BLK_INTC]),
      .intc_req_o           (blk_req[BLK_INTC]),
      .intc_rsp_valid_i     (blk_rsp_valid[BLK_INTC]),
      .intc_rsp_i           (blk_rsp[BLK_INTC]),
      .timer_req_valid_o    (blk_req_valid[BLK_TIMER]),
      .timer_req_ready_i    (blk_req_ready[BLK_TIMER]),
      .timer_req_o          (blk_req[BLK_TIMER]),
      .timer_rsp_valid_i    (blk_rsp_valid[BLK_TIMER]),
      .timer_rsp_i          (blk_rsp[BLK_TIMER]),
      .emu_req_valid_o      (blk_req_valid[BLK_EMU]),
      .emu_req_ready_i      (blk_req_ready[BLK_EMU]),
      .emu_req_o            (blk_req[BLK_EMU]),
      .emu_rsp_valid_i      (blk_rsp_valid[BLK_EMU]),
      .emu_rsp_i            (blk_rsp[BLK_EMU]),
      .status_req_valid_o   (blk_req_valid[BLK_STATUS]),
      .status_req_ready_i   (blk_req_ready[BLK_STATUS]),
      .status_req_o         (blk_req[BLK_STATUS]),
      .status_rsp_valid_i   (blk_rsp_valid[BLK_STATUS]),
      .status_rsp_i         (blk_rsp[BLK_STATUS]),
      .heartbeat_req_valid_o(blk_req_valid[BLK_HEARTBEAT]),
      .heartbeat_req_ready_i(blk_req_ready[BLK_HEARTBEAT]),
      .heartbeat_req_o      (blk_req[BLK_HEARTBEAT]),
      .heartbeat_rsp_valid_i(blk_rsp_valid[BLK_HEARTBEAT]),
      .heartbeat_rsp_i      (blk_rsp[BLK_HEARTBEAT]),
      .runctl_req_valid_o   (blk_req_valid[BLK_RUNCTL]),
      .runctl_req_ready_i   (blk_req_ready[BLK_RUNCTL]),
      .runctl_req_o         (blk_req[BLK_RUNCTL]),
      .runctl_rsp_valid_i   (blk_rsp_valid[BLK_RUNCTL]),
      .runctl_rsp_i         (blk_rsp[BLK_RUNCTL]),
      .wdt_req_valid_o      (blk_req_valid[BLK_WDT]),
      .wdt_req_ready_i      (blk_req_ready[BLK_WDT]),
      .wdt_req_o            (blk_req[BLK_WDT]),
      .wdt_rsp_valid_i      (blk_rsp_valid[BLK_WDT]),
      .wdt_rsp_i            (blk_rsp[BLK_WDT]),
      .ctq_req_valid_o      (blk_req_valid[BLK_CTQ]),
      .ctq_req_ready_i      (blk_req_ready[BLK_CTQ]),
      .ctq_req_o            (blk_req[BLK_CTQ]),
      .ctq_rsp_valid_i      (blk_rsp_valid[BLK_CTQ]),
      .ctq_rsp_i            (blk_rsp[BLK_CTQ]),
      .tcmcfg_req_valid_o   (blk_req_valid[BLK_TCMCFG]),
      .tcmcfg_req_ready_i   (blk_req_ready[BLK_TCMCFG]),
      .tcmcfg_req_o         (blk_req[BLK_TCMCFG]),
      .tcmcfg_rsp_valid_i   (blk_rsp_valid[BLK_TCMCFG]),
      .tcmcfg_rsp_i         (blk_rsp[BLK_TCMCFG]),
      .segment_req_valid_o  (blk_req_valid[BLK_SEGMENT]),
      .segment_req_ready_i  (blk_req_ready[BLK_SEGMENT]),
      .segment_req_o        (blk_req[BLK_SEGMENT]),
      .segment_rsp_valid_i  (blk_rsp_valid[BLK_SEGMENT]),
      .segment_rsp_i        (blk_rsp[BLK_SEGMENT]),
      .inject_req_valid_o   (blk_req_valid[BLK_INJECT]),
      .inject_req_ready_i   (blk_req_ready[BLK_INJECT]),
      .inject_req_o         (blk_req[BLK_INJECT]),
      .inject_rsp_valid_i   (blk_rsp_valid[BLK_INJECT]),
      .inject_rsp_i         (blk_rsp[BLK_INJECT])
  );

  // ------------------------------- run controller -------------------------------------------
  idscp_rc_top #(
      .Cfg(Cfg)
  ) u_rc (
      .clk_i         (clk_core_i),
      .rst_ni        (rst_n),
      .rb_req_valid_i(blk_req_valid[BLK_RUNCTL]),
      .rb_req_ready_o(blk_req_ready[BLK_RUNCTL]),
      .rb_req_i      (blk_req[BLK_RUNCTL]),
      .rb_rsp_valid_o(blk_rsp_valid[BLK_RUNCTL]),
      .rb_rsp_o      (blk_rsp[BLK_RUNCTL]),
      .rc_ctrl_o     (rc_ctrl),
      .rc_status_i   (rc_status),
      .resv_clear_o  (resv_clear),
      .irq_o         (rc_irq),
      .err_o         (err_rc)
  );

  // ------------------------------- register blocks not in this build ------------------------
  // Interrupt controller, timer, error management unit, status, heartbeat, watchdog, context
  // queue and error injection answer every access with an error.
  for (genvar b = 0; b < NumBlocks; b++) begin : gen_blk_stub
    if (b != BLK_RUNCTL && b != BLK_TCMCFG && b != BLK_SEGMENT) begin : gen_stub
      idscp_rb_stub u_stub (
          .clk_i         (clk_core_i),
          .rst_ni        (rst_n),
          .rb_req_valid_i(blk_req_valid[b]),
          .rb_req_ready_o(blk_req_ready[b]),
          .rb_req_i      (blk_req[b]),
          .rb_rsp_valid_o(blk_rsp_valid[b]),
          .rb_rsp_o      (blk_rsp[b])
      );
    end
  end

  // The fast page (context queue pop, heartbeat) is not part of this build: every access
  // answers with an error, so a pop takes a load access fault.
  idscp_rb_stub u_fp_stub (
      .clk_i         (clk_core_i),
      .rst_ni        (rst_n),
      .rb_req_valid_i(fp_req_valid),
      .rb_req_ready_o(fp_req_ready),
      .rb_req_i      (fp_req),
      .rb_rsp_valid_o(fp_rsp_valid),
      .rb_rsp_o      (fp_rsp)
  );

  // ------------------------------- interrupts and time --------------------------------------
  // Without the interrupt controller and the timer in this build, external, timer and software
  // interrupts stay low and the time base reads zero. Local interrupts that exist are wired.
  assign mtime = '0;

  always_comb begin : p_cc_irq
    cc_irq = '0;
    cc_irq.local_irq[CcLocalRunctl] = rc_irq;
  end

  always_comb begin : p_cmp_irq
    cmp_irq = '0;
  end

  // ------------------------------- debug port -----------------------------------------------
  // The debug module is not part of this build: every APB access completes at once with an error.
  assign apb_pready_o = 1'b1;
  assign apb_prdata_o = '0;
  assign apb_pslverr_o = apb_psel_i && apb_penable_i;

  // ------------------------------- error outputs and watchdog -------------------------------
  // Without the error management unit, events are not recorded and the outputs stay low;
  // without the watchdog, no system reset is requested.
  assign err_uncorrected_o = 1'b0;
  assign err_fatal_o = 1'b0;
  assign wdt_reset_req_o = 1'b0;

  // Outputs of units whose consumers (error management unit, debug module, status block) are
  // not part of this build.
  logic unused_signals;
  assign unused_signals = ^{
    rst_aon_n,
    irq_i,
    apb_pwrite_i,
    apb_paddr_i,
    apb_pwdata_i,
    apb_pstrb_i,
    cmp_bus_err,
    voter_count,
    tcm_init_done,
    err_cc,
    err_cmp_fw,
    err_ic,
    err_dc,
    err_rf,
    err_itcm,
    err_dtcm,
    err_fw,
    err_axi,
    err_rc,
    cc_dbg_rsp,
    cmp_dbg_rsp,
    dbg_rb_req_ready,
    dbg_rb_rsp_valid,
    dbg_rb_rsp,
    mem_req_ready[MEM_SRC_DBG],
    mem_rsp_valid[MEM_SRC_DBG],
    mem_rsp[MEM_SRC_DBG]
  };

endmodule
