// idscp_emu_top: error management unit and error injection register block.
// Registers the 21 error event ports, keeps one record and one corrected-event counter per bank
// (idscp_emu_bank), interrupts the control core (firmware first) and drives the uncorrected and
// fatal levels of the SoC error aggregator. Holds the injection controls of the protected arrays
// (idscp_emu_inject). A B_STATUS clear acts only with the record's sequence number; a stale
// clear is counted. Every register is an idscp_tmr_reg; their copy disagreements of a cycle
// give one corrected event (ERR_SRC_EMU_VOTER) on voter_err_o in the next cycle.
// Latency from events_i in cycle e: record valid, overflow, sequence number and irq_o (record)
// in e + 2 (two edges: input register, record); err_uncorrected_o and err_fatal_o in e + 3
// (from a flop); corrected count in e + 3; threshold flag and irq_o (threshold) in e + 4.
// Register blocks: request always accepted, response one cycle later from flops.
// irq_o is an OR of flops; every other output is a flop. No input reaches an output
// combinationally.
`include "idscp_assert.svh"

module idscp_emu_top #(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain,
    localparam int unsigned NumInj = idscp_pkg::num_inj_arrays(Cfg)
) (
    // Clock and reset
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    // Error events, indexed by idscp_pkg::err_port_e
    input  idscp_pkg::err_event_t [idscp_pkg::NumErrPorts-1:0] events_i,
    // Register bus: EMU block (shared segment)
    input  logic                                               rb_req_valid_i,
    output logic                                               rb_req_ready_o,
    input  idscp_pkg::rb_req_t                                 rb_req_i,
    output logic                                               rb_rsp_valid_o,
    output idscp_pkg::rb_rsp_t                                 rb_rsp_o,
    // Register bus: error injection block (private segment)
    input  logic                                               inj_req_valid_i,
    output logic                                               inj_req_ready_o,
    input  idscp_pkg::rb_req_t                                 inj_req_i,
    output logic                                               inj_rsp_valid_o,
    output idscp_pkg::rb_rsp_t                                 inj_rsp_o,
    // Injection controls to the protected arrays, indexed by idscp_pkg::Inj*
    output idscp_pkg::inj_ctrl_t  [                NumInj-1:0] inj_o,
    input  logic                  [                NumInj-1:0] inj_done_i,
    // Interrupt to the control core (local interrupt bit CcLocalEmu), level
    output logic                                               irq_o,
    // Outputs to the SoC error aggregator, levels
    output logic                                               err_uncorrected_o,
    output logic                                               err_fatal_o,
    // Voter disagreements as corrected error events (ERR_SRC_EMU_VOTER), from a flop; the
    // complex feeds it back into events_i[ERR_PORT_EMU_VOTER]
    output idscp_pkg::err_event_t                              voter_err_o
);

  import idscp_pkg::*;
  import idscp_emu_pkg::*;

  localparam int unsigned NumPorts = NumErrPorts;
  localparam int unsigned NumBanks = Cfg.emu_banks;

  `IDSCP_STATIC_ASSERT(gen_cfg_check, idscp_cfg_pkg::cfg_check(Cfg), "illegal configuration")

  // ------------------------------- event input register ------------------------------------
  // Valid bits are control state (loaded every cycle); the payload registers load only with a
  // valid event. The payload is the event without its valid bit (the struct's top bit).
  localparam int unsigned EvPayloadW = $bits(err_event_t) - 1;

  err_event_t [NumPorts-1:0] ev_q;
  logic [NumPorts-1:0] err_ev;

  for (genvar p = 0; p < NumPorts; p++) begin : gen_ev_q
    logic err_valid;
    logic err_payload;

    idscp_tmr_reg #(
        .Width(1)
    ) u_ev_valid_q (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (1'b1),
        .d_i   (events_i[p].valid),
        .q_o   (ev_q[p].valid),
        .err_o (err_valid)
    );

    idscp_tmr_reg #(
        .Width(EvPayloadW)
    ) u_ev_payload_q (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (events_i[p].valid),
        .d_i   (events_i[p][EvPayloadW-1:0]),
        .q_o   (ev_q[p][EvPayloadW-1:0]),
        .err_o (err_payload)
    );

    assign err_ev[p] = err_valid || err_payload;
  end

  // ------------------------------- register block ------------------------------------------
  emu_bank_view_t [NumBanks-1:0] view;
  emu_bank_wr_t [NumBanks-1:0] bank_wr;
  word_t bank_wdata;
  logic [3:0] bank_strb;
  logic [NumBanks-1:0] bank_stale;
  logic err_regs;

  idscp_emu_regs #(
      .Cfg(Cfg)
  ) u_regs (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rb_req_valid_i(rb_req_valid_i),
      .rb_req_ready_o(rb_req_ready_o),
      .rb_req_i      (rb_req_i),
      .rb_rsp_valid_o(rb_rsp_valid_o),
      .rb_rsp_o      (rb_rsp_o),
      .view_i        (view),
      .wr_o          (bank_wr),
      .wdata_o       (bank_wdata),
      .strb_o        (bank_strb),
      .stale_i       (bank_stale),
      .err_o         (err_regs)
  );

  // ------------------------------- record banks --------------------------------------------
  logic [NumBanks-1:0] err_bank;

  for (genvar b = 0; b < NumBanks; b++) begin : gen_bank
    idscp_emu_bank #(
        .Cfg (Cfg),
        .Bank(b)
    ) u_bank (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .ev_i   (ev_q),
        .wr_i   (bank_wr[b]),
        .wdata_i(bank_wdata),
        .strb_i (bank_strb),
        .view_o (view[b]),
        .stale_o(bank_stale[b]),
        .err_o  (err_bank[b])
    );
  end

  // ------------------------------- interrupt and error outputs -----------------------------
  logic [NumBanks-1:0] irq_bank;
  logic [NumBanks-1:0] ue_bank;
  logic [NumBanks-1:0] fatal_bank;
  logic err_uncorrected_q;
  logic err_fatal_q;

  for (genvar b = 0; b < NumBanks; b++) begin : gen_out
    assign irq_bank[b] = (view[b].rec.valid && view[b].ctrl.rec_ie)
                         || (view[b].th_reached && view[b].ctrl.th_ie);
    assign ue_bank[b] = view[b].rec.valid && view[b].ctrl.ue_out
                        && (view[b].rec.sev >= SEV_UNCORRECTED);
    assign fatal_bank[b] = view[b].rec.valid && (view[b].rec.sev == SEV_FATAL);
  end

  // irq_o is sampled by the control core's interrupt register: an OR of flops keeps the record
  // interrupt at two edges from events_i. The aggregator levels leave from flops (glitch free).
  assign irq_o = |irq_bank;

  logic err_uncorrected_cp;
  logic err_fatal_cp;

  idscp_tmr_reg #(
      .Width(1)
  ) u_err_uncorrected_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (|ue_bank),
      .q_o   (err_uncorrected_q),
      .err_o (err_uncorrected_cp)
  );

  idscp_tmr_reg #(
      .Width(1)
  ) u_err_fatal_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (|fatal_bank),
      .q_o   (err_fatal_q),
      .err_o (err_fatal_cp)
  );

  assign err_uncorrected_o = err_uncorrected_q;
  assign err_fatal_o = err_fatal_q;

  // ------------------------------- error injection block -----------------------------------
  logic err_inject;

  idscp_emu_inject #(
      .Cfg(Cfg)
  ) u_inject (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rb_req_valid_i(inj_req_valid_i),
      .rb_req_ready_o(inj_req_ready_o),
      .rb_req_i      (inj_req_i),
      .rb_rsp_valid_o(inj_rsp_valid_o),
      .rb_rsp_o      (inj_rsp_o),
      .inj_o         (inj_o),
      .inj_done_i    (inj_done_i),
      .err_o         (err_inject)
  );

  // ------------------------------- voter event ---------------------------------------------
  // Copy disagreements of every register of the unit, one corrected event per cycle, from a
  // triplicated register; that register's own disagreement is folded into the next cycle's
  // event. The complex feeds the event back into events_i[ERR_PORT_EMU_VOTER]: it reaches the
  // record of the voters' bank three edges after the disagreement (this register, the input
  // register, the record), through registers whose one-copy upsets the vote masks.
  logic err_any;
  logic err_self;
  logic voter_valid_q;

  assign err_any = (|err_ev) || (|err_bank) || err_regs || err_inject || err_uncorrected_cp
                   || err_fatal_cp || err_self;

  idscp_tmr_reg #(
      .Width(1)
  ) u_voter_err_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (err_any),
      .q_o   (voter_valid_q),
      .err_o (err_self)
  );

  always_comb begin : p_voter_err
    voter_err_o = '0;
    voter_err_o.valid = voter_valid_q;
    voter_err_o.src = ERR_SRC_EMU_VOTER;
    voter_err_o.sev = SEV_CORRECTED;
  end

  // ------------------------------- assertions ----------------------------------------------
  // Every valid event reaches the bank stage in the next cycle.
  for (genvar p = 0; p < NumPorts; p++) begin : gen_ev_assert
    `IDSCP_ASSERT(a_ev_registered,
                  events_i[p].valid |=> (ev_q[p].valid && (ev_q[p] == $past(events_i[p]))), clk_i,
                  rst_ni)
  end
  // Record interrupt two edges after the event (with the bank's record interrupt enabled and
  // B_CTRL not written in between).
  for (genvar b = 0; b < NumBanks; b++) begin : gen_lat_assert
    logic [NumPorts-1:0] bank_ev;
    for (genvar p = 0; p < NumPorts; p++) begin : gen_port
      assign bank_ev[p] = ev_q[p].valid && (emu_bank_of(
          Cfg, ev_q[p].src
      ) == idscp_cfg_pkg::EmuBankIdxW'(b));
    end
    `IDSCP_ASSERT(a_rec_latency, ((|bank_ev) && view[b].ctrl.rec_ie && !bank_wr[b].ctrl) |=> irq_o,
                  clk_i, rst_ni)
  end
  `IDSCP_ASSERT_KNOWN(a_irq_known, irq_o, clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(a_err_known, {err_uncorrected_o, err_fatal_o}, clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(a_voter_known, voter_err_o.valid, clk_i, rst_ni)
  // Every disagreement of a cycle gives the voter event of the next cycle.
  `IDSCP_ASSERT(a_voter_follows, err_any |=> voter_err_o.valid, clk_i, rst_ni)

endmodule
