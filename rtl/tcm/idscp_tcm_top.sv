// idscp_tcm_top: TCM subsystem of the complex.
// ITCM (64-bit rows, two SECDED lanes) and DTCM (two banks of SECDED words split by the top offset
// bit), each RAM with its own arbiter (control core > external > compute > scrubber, with
// anti-starvation counters), the compute firewall, the AMO unit and LR/SC reservations, the init
// engine, the background scrubber with the scrub write-back, error injection, SECDED error
// events and the TCMCFG register block.
// TCM ports ccd, cci, ext, cmpd, cmpi: ready is the combinational grant; every granted request is
// answered exactly TcmRspLatency = 2 cycles after the grant, from flops, never back-pressured.
// The control core's ports (ccd, cci) also carry the raw copy of every RAM read in grant + 1
// (not corrected, with a non-zero-syndrome flag, unregistered); the other ports have none.
// Register bus: ready = 1, response in the next cycle.
// Error events: one output per RAM and one for the scrubber, SECDED in grant + 2 (the RAM read
// cycle + 2), firewall in grant + 1; each output carries at most one event per cycle, no event is
// dropped. Injection done pulses in the write cycle.
// Performance-monitor taps (Cfg.zihpm), registered: bit k of hpm_fetch_loss_o / hpm_data_loss_o
// is set in the cycle after a request of hart k (0 the control core, 1..N the compute harts)
// waited, not granted, at the instruction (cci, cmpi) or data (ccd, cmpd) port; 0 without zihpm.
// Memory self-test (Cfg.mbist): a collar per RAM lane and the row-remap spare rows; a tested RAM
// blocks every grant and re-runs its init engine afterwards, so init_done_o falls meanwhile.
`include "idscp_assert.svh"

module idscp_tcm_top #(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    // Control-core data port
    input  logic                                          ccd_req_valid_i,
    output logic                                          ccd_req_ready_o,
    input  idscp_pkg::tcm_req_t                           ccd_req_i,
    output logic                                          ccd_rsp_valid_o,
    output idscp_pkg::tcm_rsp_t                           ccd_rsp_o,
    output logic                                          ccd_raw_valid_o,
    output idscp_pkg::dword_t                             ccd_raw_rdata_o,
    output logic                                          ccd_raw_syn_o,
    // Control-core instruction fetch port
    input  logic                                          cci_req_valid_i,
    output logic                                          cci_req_ready_o,
    input  idscp_pkg::tcm_req_t                           cci_req_i,
    output logic                                          cci_rsp_valid_o,
    output idscp_pkg::tcm_rsp_t                           cci_rsp_o,
    output logic                                          cci_raw_valid_o,
    output idscp_pkg::dword_t                             cci_raw_rdata_o,
    output logic                                          cci_raw_syn_o,
    // AXI subordinate and debug system bus port
    input  logic                                          ext_req_valid_i,
    output logic                                          ext_req_ready_o,
    input  idscp_pkg::tcm_req_t                           ext_req_i,
    output logic                                          ext_rsp_valid_o,
    output idscp_pkg::tcm_rsp_t                           ext_rsp_o,
    // Compute-core data port
    input  logic                                          cmpd_req_valid_i,
    output logic                                          cmpd_req_ready_o,
    input  idscp_pkg::tcm_req_t                           cmpd_req_i,
    output logic                                          cmpd_rsp_valid_o,
    output idscp_pkg::tcm_rsp_t                           cmpd_rsp_o,
    // Compute-core instruction fetch port
    input  logic                                          cmpi_req_valid_i,
    output logic                                          cmpi_req_ready_o,
    input  idscp_pkg::tcm_req_t                           cmpi_req_i,
    output logic                                          cmpi_rsp_valid_o,
    output idscp_pkg::tcm_rsp_t                           cmpi_rsp_o,
    // TCMCFG register block
    input  logic                                          rb_req_valid_i,
    output logic                                          rb_req_ready_o,
    input  idscp_pkg::rb_req_t                            rb_req_i,
    output logic                                          rb_rsp_valid_o,
    output idscp_pkg::rb_rsp_t                            rb_rsp_o,
    // Reservation clear per compute hart (restart or trap), bit h-1 for hart h
    input  logic                  [Cfg.num_cmp_harts-1:0] resv_clear_i,
    // Firewall window to the load-store unit
    output idscp_pkg::fw_window_t                         fw_window_o,
    // Init engine done
    output logic                                          init_done_o,
    // Error events to the error management unit
    output idscp_pkg::err_event_t                         err_itcm_o,
    output idscp_pkg::err_event_t                         err_dtcm0_o,
    output idscp_pkg::err_event_t                         err_dtcm1_o,
    output idscp_pkg::err_event_t                         err_scrub_o,
    output idscp_pkg::err_event_t                         err_fw_o,
    // Error injection (index 0 ITCM, 1 DTCM bank 0, 2 DTCM bank 1) and done pulses
    input  idscp_pkg::inj_ctrl_t  [                  2:0] inj_i,
    output logic                  [                  2:0] inj_done_o,
    // Performance-monitor taps: arbitration losses per hart id (index 0: control core)
    output logic                  [  Cfg.num_cmp_harts:0] hpm_fetch_loss_o,
    output logic                  [  Cfg.num_cmp_harts:0] hpm_data_loss_o,
    // Memory self-test (Cfg.mbist; the input defaults to idle): broadcast request, responses
    // of the ITCM and the DTCM banks (index as the RAMs)
    input  idscp_pkg::mbist_req_t                         bist_req_i = '0,
    output idscp_pkg::mbist_rsp_t [                  2:0] bist_rsp_o
);

  import idscp_pkg::*;
  import idscp_tcm_pkg::*;

  localparam int unsigned NumHarts = Cfg.num_cmp_harts;
  localparam int unsigned DtcmOffW = $clog2(Cfg.dtcm_bytes);
  localparam int unsigned ResvW = DtcmOffW - 2;
  localparam int unsigned NumPorts = 5;
  localparam int unsigned ItcmRows = Cfg.itcm_bytes / (MaxLanes * LaneBytes);
  localparam int unsigned DtcmBankWords = Cfg.dtcm_bytes / (2 * LaneBytes);
  localparam addr_t Dtcm1Base = DtcmBase | addr_t'(Cfg.dtcm_bytes / 2);

  `IDSCP_STATIC_ASSERT(gen_cfg_check, idscp_cfg_pkg::cfg_check(Cfg), "illegal configuration")
  `IDSCP_STATIC_ASSERT(gen_latency_check, TcmRspLatency == 2, "pipeline built for latency 2")
  `IDSCP_STATIC_ASSERT(
      gen_inj_check,
      (InjItcm == 32'(TGT_ITCM)) && (InjDtcm0 == 32'(TGT_DTCM0)) && (InjDtcm1 == 32'(TGT_DTCM1)),
      "injection index order is the RAM order")

  // ---------------------------------------------------------------------------------------------
  // Register block
  // ---------------------------------------------------------------------------------------------
  logic [DtcmOffW-1:0] fw_base;
  logic [DtcmOffW:0] fw_limit;
  logic [StarveW-1:0] starve_limit;
  logic scrub_enable;
  logic [ScrubIntervalW-1:0] scrub_interval;
  logic [ScrubCountW-1:0] scrub_count;
  addr_t scrub_pos;
  tcm_remap_t [NumRams-1:0] remap;
  logic [NumRams-1:0] remap_load;

  idscp_tcm_regs #(
      .Cfg(Cfg)
  ) u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .rb_req_valid_i  (rb_req_valid_i),
      .rb_req_ready_o  (rb_req_ready_o),
      .rb_req_i        (rb_req_i),
      .rb_rsp_valid_o  (rb_rsp_valid_o),
      .rb_rsp_o        (rb_rsp_o),
      .priv_base_o     (fw_base),
      .priv_limit_o    (fw_limit),
      .starve_limit_o  (starve_limit),
      .fw_window_o     (fw_window_o),
      .scrub_enable_o  (scrub_enable),
      .scrub_interval_o(scrub_interval),
      .scrub_count_i   (scrub_count),
      .scrub_pos_i     (scrub_pos),
      .remap_o         (remap),
      .remap_load_o    (remap_load)
  );

  // ---------------------------------------------------------------------------------------------
  // Ports (index = arbiter requester index)
  // ---------------------------------------------------------------------------------------------
  logic init_done_q;
  logic [NumPorts-1:0] port_valid;
  logic [NumPorts-1:0] port_ready;
  tcm_req_t [NumPorts-1:0] port_req;
  logic [NumPorts-1:0] port_rsp_valid;
  tcm_rsp_t [NumPorts-1:0] port_rsp;
  logic [NumPorts-1:0] port_raw_valid;
  dword_t [NumPorts-1:0] port_raw_rdata;
  logic [NumPorts-1:0] port_raw_syn;
  logic [NumPorts-1:0][NumRams-1:0] port_ram_req;
  tcm_dreq_t [NumPorts-1:0] port_dreq;
  logic [NumPorts-1:0][NumRams-1:0] port_ram_gnt;
  err_event_t [NumPorts-1:0] port_fw_err;
  tcm_ram_rsp_t [NumRams-1:0] ram_rsp;
  logic [NumHarts-1:0] resv_valid;
  logic [NumHarts-1:0][ResvW-1:0] resv_addr;

  assign port_valid[ReqCcd] = ccd_req_valid_i;
  assign port_req[ReqCcd] = ccd_req_i;
  assign ccd_req_ready_o = port_ready[ReqCcd];
  assign ccd_rsp_valid_o = port_rsp_valid[ReqCcd];
  assign ccd_rsp_o = port_rsp[ReqCcd];
  assign ccd_raw_valid_o = port_raw_valid[ReqCcd];
  assign ccd_raw_rdata_o = port_raw_rdata[ReqCcd];
  assign ccd_raw_syn_o = port_raw_syn[ReqCcd];

  assign port_valid[ReqCci] = cci_req_valid_i;
  assign port_req[ReqCci] = cci_req_i;
  assign cci_req_ready_o = port_ready[ReqCci];
  assign cci_rsp_valid_o = port_rsp_valid[ReqCci];
  assign cci_rsp_o = port_rsp[ReqCci];
  assign cci_raw_valid_o = port_raw_valid[ReqCci];
  assign cci_raw_rdata_o = port_raw_rdata[ReqCci];
  assign cci_raw_syn_o = port_raw_syn[ReqCci];

  assign port_valid[ReqExt] = ext_req_valid_i;
  assign port_req[ReqExt] = ext_req_i;
  assign ext_req_ready_o = port_ready[ReqExt];
  assign ext_rsp_valid_o = port_rsp_valid[ReqExt];
  assign ext_rsp_o = port_rsp[ReqExt];

  assign port_valid[ReqCmpd] = cmpd_req_valid_i;
  assign port_req[ReqCmpd] = cmpd_req_i;
  assign cmpd_req_ready_o = port_ready[ReqCmpd];
  assign cmpd_rsp_valid_o = port_rsp_valid[ReqCmpd];
  assign cmpd_rsp_o = port_rsp[ReqCmpd];

  assign port_valid[ReqCmpi] = cmpi_req_valid_i;
  assign port_req[ReqCmpi] = cmpi_req_i;
  assign cmpi_req_ready_o = port_ready[ReqCmpi];
  assign cmpi_rsp_valid_o = port_rsp_valid[ReqCmpi];
  assign cmpi_rsp_o = port_rsp[ReqCmpi];

  // Port properties: master class, fetch only, compute (firewall), atomics.
  localparam tcm_master_e [NumPorts-1:0] PortMaster = {
    TCM_MST_CMP, TCM_MST_CMP, TCM_MST_EXT, TCM_MST_CC, TCM_MST_CC
  };
  localparam logic [NumPorts-1:0] PortFetch = 5'b10010;
  localparam logic [NumPorts-1:0] PortCompute = 5'b11000;
  localparam logic [NumPorts-1:0] PortAtomics = 5'b01000;

  for (genvar p = 0; p < NumPorts; p++) begin : gen_port
    idscp_tcm_port #(
        .Cfg      (Cfg),
        .Master   (PortMaster[p]),
        .FetchOnly(PortFetch[p]),
        .Compute  (PortCompute[p]),
        .Atomics  (PortAtomics[p])
    ) u_port (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .req_valid_i (port_valid[p]),
        .req_ready_o (port_ready[p]),
        .req_i       (port_req[p]),
        .rsp_valid_o (port_rsp_valid[p]),
        .rsp_o       (port_rsp[p]),
        .raw_valid_o (port_raw_valid[p]),
        .raw_rdata_o (port_raw_rdata[p]),
        .raw_syn_o   (port_raw_syn[p]),
        .ram_req_o   (port_ram_req[p]),
        .dreq_o      (port_dreq[p]),
        .ram_gnt_i   (port_ram_gnt[p]),
        .ram_rsp_i   (ram_rsp),
        .init_done_i (init_done_q),
        .fw_base_i   (fw_base),
        .fw_limit_i  (fw_limit),
        .resv_valid_i(resv_valid),
        .resv_addr_i (resv_addr),
        .fw_err_o    (port_fw_err[p])
    );
  end

  // ---------------------------------------------------------------------------------------------
  // RAM controllers: ITCM, DTCM bank 0, DTCM bank 1
  // ---------------------------------------------------------------------------------------------
  logic [NumRams-1:0][NumReq-1:0] ram_req_valid;
  tcm_dreq_t [NumRams-1:0][NumReq-1:0] ram_req;
  logic [NumRams-1:0][NumReq-1:0] ram_gnt;
  logic [NumRams-1:0] ram_gnt_valid;
  tcm_dreq_t [NumRams-1:0] ram_gnt_req;
  err_event_t [NumRams-1:0] ram_err;
  err_event_t [NumRams-1:0] ram_err_scrub;
  logic [NumRams-1:0] ram_init_done;
  tcm_rd_res_t [NumRams-1:0] ram_rd_res;
  logic [NumRams-1:0][MaxLanes-1:0] ram_wb_hit;
  logic [NumRams-1:0] scrub_req_valid;
  tcm_dreq_t [NumRams-1:0] scrub_req;
  logic [NumRams-1:0] scrub_gnt;
  logic [NumRams-1:0] scrub_wb_valid;
  logic [NumRams-1:0][IdxW-1:0] scrub_wb_idx;

  // Requesters of each RAM: the five ports, then the scrubber (its own request per RAM).
  always_comb begin
    for (int unsigned r = 0; r < NumRams; r++) begin
      for (int unsigned p = 0; p < NumPorts; p++) begin
        ram_req[r][p] = port_dreq[p];
        ram_req_valid[r][p] = port_ram_req[p][r];
      end
      ram_req[r][ReqScrub] = scrub_req[r];
      ram_req_valid[r][ReqScrub] = scrub_req_valid[r];
      scrub_gnt[r] = ram_gnt[r][ReqScrub];
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      for (int unsigned r = 0; r < NumRams; r++) begin
        port_ram_gnt[p][r] = ram_gnt[r][p];
      end
    end
  end

  idscp_tcm_ctrl #(
      .Cfg         (Cfg),
      .Lanes       (MaxLanes),
      .Depth       (ItcmRows),
      .AmoEn       (1'b0),
      .Writers     (ItcmWriters),
      .ErrBase     (ItcmBase),
      .RowBytesLog2(3),
      .ErrSrc      (ERR_SRC_ITCM),
      .MbistIdx    (int'(idscp_mbist_pkg::MB_ITCM))
  ) u_itcm (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .req_valid_i   (ram_req_valid[TGT_ITCM]),
      .req_i         (ram_req[TGT_ITCM]),
      .gnt_o         (ram_gnt[TGT_ITCM]),
      .starve_limit_i(starve_limit),
      .init_done_i   (init_done_q),
      .gnt_valid_o   (ram_gnt_valid[TGT_ITCM]),
      .gnt_req_o     (ram_gnt_req[TGT_ITCM]),
      .rsp_o         (ram_rsp[TGT_ITCM]),
      .rd_res_o      (ram_rd_res[TGT_ITCM]),
      .wb_valid_i    (scrub_wb_valid[TGT_ITCM]),
      .wb_idx_i      (scrub_wb_idx[TGT_ITCM]),
      .wb_hit_o      (ram_wb_hit[TGT_ITCM]),
      .err_o         (ram_err[TGT_ITCM]),
      .err_scrub_o   (ram_err_scrub[TGT_ITCM]),
      .inj_i         (inj_i[InjItcm]),
      .inj_done_o    (inj_done_o[InjItcm]),
      .init_done_o   (ram_init_done[TGT_ITCM]),
      .bist_req_i    (bist_req_i),
      .bist_rsp_o    (bist_rsp_o[TGT_ITCM]),
      .remap_i       (remap[TGT_ITCM]),
      .remap_load_i  (remap_load[TGT_ITCM])
  );

  for (genvar b = 0; b < 2; b++) begin : gen_dtcm_bank
    idscp_tcm_ctrl #(
        .Cfg         (Cfg),
        .Lanes       (1),
        .Depth       (DtcmBankWords),
        .AmoEn       (1'b1),
        .Writers     (DtcmWriters),
        .ErrBase     ((b == 0) ? DtcmBase : Dtcm1Base),
        .RowBytesLog2(2),
        .ErrSrc      (ERR_SRC_DTCM),
        .MbistIdx    (int'(idscp_mbist_pkg::MB_DTCM0) + b)
    ) u_bank (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .req_valid_i   (ram_req_valid[TGT_DTCM0+b]),
        .req_i         (ram_req[TGT_DTCM0+b]),
        .gnt_o         (ram_gnt[TGT_DTCM0+b]),
        .starve_limit_i(starve_limit),
        .init_done_i   (init_done_q),
        .gnt_valid_o   (ram_gnt_valid[TGT_DTCM0+b]),
        .gnt_req_o     (ram_gnt_req[TGT_DTCM0+b]),
        .rsp_o         (ram_rsp[TGT_DTCM0+b]),
        .rd_res_o      (ram_rd_res[TGT_DTCM0+b]),
        .wb_valid_i    (scrub_wb_valid[TGT_DTCM0+b]),
        .wb_idx_i      (scrub_wb_idx[TGT_DTCM0+b]),
        .wb_hit_o      (ram_wb_hit[TGT_DTCM0+b]),
        .err_o         (ram_err[TGT_DTCM0+b]),
        .err_scrub_o   (ram_err_scrub[TGT_DTCM0+b]),
        .inj_i         (inj_i[InjDtcm0+b]),
        .inj_done_o    (inj_done_o[InjDtcm0+b]),
        .init_done_o   (ram_init_done[TGT_DTCM0+b]),
        .bist_req_i    (bist_req_i),
        .bist_rsp_o    (bist_rsp_o[TGT_DTCM0+b]),
        .remap_i       (remap[TGT_DTCM0+b]),
        .remap_load_i  (remap_load[TGT_DTCM0+b])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= &ram_init_done;
    end
  end

  assign init_done_o = init_done_q;

  // ---------------------------------------------------------------------------------------------
  // Background scrubber and scrub write-back
  // ---------------------------------------------------------------------------------------------
  idscp_tcm_scrub #(
      .Cfg(Cfg)
  ) u_scrub (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .enable_i   (scrub_enable),
      .interval_i (scrub_interval),
      .init_done_i(init_done_q),
      .count_o    (scrub_count),
      .pos_o      (scrub_pos),
      .req_valid_o(scrub_req_valid),
      .req_o      (scrub_req),
      .gnt_i      (scrub_gnt),
      .rd_res_i   (ram_rd_res),
      .wb_valid_o (scrub_wb_valid),
      .wb_idx_o   (scrub_wb_idx),
      .wb_hit_i   (ram_wb_hit)
  );

  // ---------------------------------------------------------------------------------------------
  // Reservations
  // ---------------------------------------------------------------------------------------------
  idscp_tcm_resv #(
      .Cfg(Cfg)
  ) u_resv (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .gnt_valid_i (ram_gnt_valid[TGT_DTCM1:TGT_DTCM0]),
      .gnt_req_i   (ram_gnt_req[TGT_DTCM1:TGT_DTCM0]),
      .resv_clear_i(resv_clear_i),
      .valid_o     (resv_valid),
      .addr_o      (resv_addr)
  );

  // ---------------------------------------------------------------------------------------------
  // Error events
  // ---------------------------------------------------------------------------------------------
  // One flop per RAM (demand reads) and one for the scrubber, whose single read in flight makes
  // at most one of the three scrubber events valid per cycle (AND-OR merge).
  err_event_t [NumRams-1:0] err_ram_q;
  err_event_t err_scrub_q;
  err_event_t err_scrub_d;

  always_comb begin
    err_scrub_d = '0;
    for (int unsigned r = 0; r < NumRams; r++) begin
      if (ram_err_scrub[r].valid) begin
        err_scrub_d = err_event_t'(err_scrub_d | ram_err_scrub[r]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_ram_q   <= '0;
      err_scrub_q <= '0;
    end else begin
      err_ram_q   <= ram_err;
      err_scrub_q <= err_scrub_d;
    end
  end

  assign err_itcm_o = err_ram_q[TGT_ITCM];
  assign err_dtcm0_o = err_ram_q[TGT_DTCM0];
  assign err_dtcm1_o = err_ram_q[TGT_DTCM1];
  assign err_scrub_o = err_scrub_q;

  // Only the compute data port stores: its firewall event is the subsystem's.
  assign err_fw_o = port_fw_err[ReqCmpd];

  // ---------------------------------------------------------------------------------------------
  // Performance-monitor taps: a request presented and not granted, by the hart it carries
  // ---------------------------------------------------------------------------------------------
  if (Cfg.zihpm) begin : g_hpm
    logic [NumHarts:0] fetch_loss_d;
    logic [NumHarts:0] data_loss_d;
    logic [NumHarts:0] fetch_loss_q;
    logic [NumHarts:0] data_loss_q;

    always_comb begin
      fetch_loss_d = '0;
      data_loss_d = '0;
      fetch_loss_d[0] = cci_req_valid_i && !cci_req_ready_o;
      data_loss_d[0] = ccd_req_valid_i && !ccd_req_ready_o;
      for (int unsigned h = 1; h <= NumHarts; h++) begin
        if (cmpi_req_valid_i && !cmpi_req_ready_o && (cmpi_req_i.hart == hart_id_t'(h))) begin
          fetch_loss_d[h] = 1'b1;
        end
        if (cmpd_req_valid_i && !cmpd_req_ready_o && (cmpd_req_i.hart == hart_id_t'(h))) begin
          data_loss_d[h] = 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fetch_loss_q <= '0;
        data_loss_q  <= '0;
      end else begin
        fetch_loss_q <= fetch_loss_d;
        data_loss_q  <= data_loss_d;
      end
    end

    assign hpm_fetch_loss_o = fetch_loss_q;
    assign hpm_data_loss_o  = data_loss_q;
  end else begin : g_no_hpm
    assign hpm_fetch_loss_o = '0;
    assign hpm_data_loss_o  = '0;
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  // Init done stays until reset, except that a memory self-test runs the init engine again.
  if (!Cfg.mbist) begin : gen_init_sticky
    `IDSCP_ASSERT_IMPLY(a_init_sticky, init_done_q, ##1 init_done_q, clk_i, rst_ni)
  end
  logic other_fw_err;

  assign other_fw_err = port_fw_err[ReqCcd].valid || port_fw_err[ReqCci].valid ||
      port_fw_err[ReqExt].valid || port_fw_err[ReqCmpi].valid;

  `IDSCP_ASSERT(a_one_fw_source, !other_fw_err, clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(a_init_done_known, init_done_o, clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(a_err_valid_known, {err_itcm_o.valid, err_dtcm0_o.valid, err_dtcm1_o.valid,
                                          err_scrub_o.valid, err_fw_o.valid}, clk_i, rst_ni)
  `IDSCP_ASSERT_ONEHOT0(a_one_scrub_event, {ram_err_scrub[2].valid, ram_err_scrub[1].valid,
                                            ram_err_scrub[0].valid}, clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(a_inj_done_known, inj_done_o, clk_i, rst_ni)

endmodule
