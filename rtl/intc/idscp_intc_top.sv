// idscp_intc_top: interrupt controller and machine timer of all harts.
// Function: Cfg.irq_sources asynchronous sources, each synchronized and passed through a level
// or edge gateway, with priorities 1..7 (0 = off); per target t = 0..N (hart 0 control core,
// harts 1..N compute) enables, a threshold, claim and complete (INTC block). A 64-bit mtime with
// MTIMECMP and MSIP per hart (TIMER block). Store bus-error pulses of every hart (bit 0 the
// control core's posted register-bus stores) are latched in INTC BUSERR and drive
// bus_err_irq_o.
// Latency: irq_i stable before the edge ending cycle c gives meip_o in cycle c + 6. INTC claim
// read: response 3 cycles after acceptance (ready low meanwhile); other INTC and all TIMER
// requests: response 1 cycle after acceptance. mtip_o: 2 cycles after the compared values.
// Every flop after the input synchronizers is an idscp_tmr_reg; their disagreements form one
// corrected error event per cycle on voter_err_o, one cycle after the disagreement.
// Handshakes: valid/ready requests, valid-only responses (never back-pressured).
`include "idscp_assert.svh"

module idscp_intc_top #(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain,
    localparam int unsigned N = Cfg.num_cmp_harts
) (
    // Clock and reset
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    // External interrupt sources (asynchronous)
    input  logic                  [Cfg.irq_sources-1:0] irq_i,
    // Register bus: interrupt controller block (shared segment)
    input  logic                                        rb_req_valid_i,
    output logic                                        rb_req_ready_o,
    input  idscp_pkg::rb_req_t                          rb_req_i,
    output logic                                        rb_rsp_valid_o,
    output idscp_pkg::rb_rsp_t                          rb_rsp_o,
    // Register bus: timer block (shared segment)
    input  logic                                        tmr_req_valid_i,
    output logic                                        tmr_req_ready_o,
    input  idscp_pkg::rb_req_t                          tmr_req_i,
    output logic                                        tmr_rsp_valid_o,
    output idscp_pkg::rb_rsp_t                          tmr_rsp_o,
    // Store bus-error pulses per hart (index hart id: 0 control core, 1..N compute harts)
    input  logic                  [                N:0] bus_err_i,
    // Interrupt lines per hart (index hart id: 0 control core, 1..N compute harts)
    output logic                  [                N:0] meip_o,
    output logic                  [                N:0] mtip_o,
    output logic                  [                N:0] msip_o,
    // Latched store bus-error interrupts (index hart id, INTC BUSERR bit h)
    output logic                  [                N:0] bus_err_irq_o,
    // Time base
    output logic                  [               63:0] mtime_o,
    // Voter disagreements as corrected error events (ERR_SRC_INTC_VOTER), from a flop
    output idscp_pkg::err_event_t                       voter_err_o
);

  import idscp_intc_pkg::*;

  localparam int unsigned NumSrcs = Cfg.irq_sources;
  localparam int unsigned NumTgts = N + 1;

  `IDSCP_STATIC_ASSERT(gen_cfg_check, idscp_cfg_pkg::cfg_check(Cfg), "illegal configuration")
  `IDSCP_STATIC_ASSERT(gen_prio_check, Cfg.irq_prio_levels == (1 << PrioW) - 1,
                       "idscp_intc_top: priority levels must match the priority field")

  logic [NumSrcs-1:0][PrioW-1:0] prio;
  logic [NumSrcs-1:0] edge_mode;
  logic [NumSrcs-1:0] pending;
  logic [NumSrcs-1:0] eligible;
  logic [NumTgts-1:0][NumSrcs-1:0] enable;
  logic [NumTgts-1:0][PrioW-1:0] threshold;
  logic [NumTgts-1:0] best_valid;
  logic [NumTgts-1:0][SrcIdW-1:0] best_id;
  logic claim_valid;
  logic [SrcIdW-1:0] claim_src;
  logic [TgtW-1:0] claim_tgt;
  logic complete_valid;
  logic [SrcIdW-1:0] complete_src;
  logic [TgtW-1:0] complete_tgt;
  // Voter flags
  logic err_gateway;
  logic [NumTgts-1:0] err_search;
  logic err_regs;
  logic err_timer;
  logic err_self;
  logic err_any;
  logic voter_err_q;

  idscp_intc_gateway #(
      .NumSrcs(NumSrcs)
  ) u_gateway (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .irq_i           (irq_i),
      .edge_i          (edge_mode),
      .claim_valid_i   (claim_valid),
      .claim_src_i     (claim_src),
      .claim_tgt_i     (claim_tgt),
      .complete_valid_i(complete_valid),
      .complete_src_i  (complete_src),
      .complete_tgt_i  (complete_tgt),
      .pending_o       (pending),
      .eligible_o      (eligible),
      .err_o           (err_gateway)
  );

  for (genvar t = 0; t < NumTgts; t++) begin : gen_target
    idscp_intc_search #(
        .NumSrcs(NumSrcs)
    ) u_search (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .eligible_i (eligible),
        .enable_i   (enable[t]),
        .prio_i     (prio),
        .threshold_i(threshold[t]),
        .valid_o    (best_valid[t]),
        .id_o       (best_id[t]),
        .err_o      (err_search[t])
    );
  end

  // meip is the registered search result: a candidate above the threshold exists.
  assign meip_o = best_valid;

  idscp_intc_regs #(
      .NumSrcs(NumSrcs),
      .NumTgts(NumTgts)
  ) u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .rb_req_valid_i  (rb_req_valid_i),
      .rb_req_ready_o  (rb_req_ready_o),
      .rb_req_i        (rb_req_i),
      .rb_rsp_valid_o  (rb_rsp_valid_o),
      .rb_rsp_o        (rb_rsp_o),
      .bus_err_i       (bus_err_i),
      .bus_err_irq_o   (bus_err_irq_o),
      .prio_o          (prio),
      .edge_o          (edge_mode),
      .pending_i       (pending),
      .eligible_i      (eligible),
      .enable_o        (enable),
      .threshold_o     (threshold),
      .best_valid_i    (best_valid),
      .best_id_i       (best_id),
      .claim_valid_o   (claim_valid),
      .claim_src_o     (claim_src),
      .claim_tgt_o     (claim_tgt),
      .complete_valid_o(complete_valid),
      .complete_src_o  (complete_src),
      .complete_tgt_o  (complete_tgt),
      .err_o           (err_regs)
  );

  idscp_intc_timer #(
      .NumHarts(NumTgts)
  ) u_timer (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .tmr_req_valid_i(tmr_req_valid_i),
      .tmr_req_ready_o(tmr_req_ready_o),
      .tmr_req_i      (tmr_req_i),
      .tmr_rsp_valid_o(tmr_rsp_valid_o),
      .tmr_rsp_o      (tmr_rsp_o),
      .mtip_o         (mtip_o),
      .msip_o         (msip_o),
      .mtime_o        (mtime_o),
      .err_o          (err_timer)
  );

  `IDSCP_ASSERT_KNOWN(a_meip_known, meip_o, clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(a_bus_err_irq_known, bus_err_irq_o, clk_i, rst_ni)
  // A claim takes a source of its own target's candidates (checked again in the gateway).
  `IDSCP_ASSERT_IMPLY(a_claim_enabled, claim_valid, enable[claim_tgt][claim_src], clk_i, rst_ni)

  // Voter disagreements of every register of the unit, one event per cycle, from a flop. The
  // event register's own disagreement is folded into the next cycle's event.
  assign err_any = err_gateway || (|err_search) || err_regs || err_timer || err_self;

  idscp_tmr_reg #(
      .Width(1)
  ) u_voter_err_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (err_any),
      .q_o   (voter_err_q),
      .err_o (err_self)
  );

  always_comb begin : p_voter_err
    voter_err_o = '0;
    voter_err_o.valid = voter_err_q;
    voter_err_o.src = idscp_pkg::ERR_SRC_INTC_VOTER;
    voter_err_o.sev = idscp_pkg::SEV_CORRECTED;
  end

  `IDSCP_ASSERT_KNOWN(a_voter_err_known, voter_err_o.valid, clk_i, rst_ni)

endmodule
