// idscp_emu_top: error management unit and error injection register block.
// Registers the 21 error event ports, keeps one record and one corrected-event counter per bank
// (idscp_emu_bank), interrupts the control core (firmware first) and drives the uncorrected and
// fatal levels of the SoC error aggregator. Holds the injection controls of the protected arrays
// (idscp_emu_inject).
// A B_STATUS clear acts only with the record's sequence number; a stale clear is counted.
// Latency from events_i in cycle e: record valid, overflow, sequence number and irq_o (record)
// in e + 2 (two edges: input register, record); err_uncorrected_o and err_fatal_o in e + 3
// (from a flop); corrected count in e + 3; threshold flag and irq_o (threshold) in e + 4.
// Register blocks: request always accepted, response one cycle later from flops.
// irq_o is an OR of flops; every other output is a flop. No input reaches an output
// combinationally.
`include "idscp_assert.svh"

module idscp_emu_top #(
    parameter idscp_cfg_pkg::cfg_t Cfg = idscp_cfg_pkg::CfgServerMain,
    localparam int unsigned NumInj = idscp_pkg::NumInjFixed + Cfg.num_cmp_harts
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
  // Valid bits are control state (reset); the payload flops load only with a valid event.
  err_event_t [NumPorts-1:0] ev_q;

  for (genvar p = 0; p < NumPorts; p++) begin : gen_ev_q
    always_ff @(posedge clk_i or negedge rst_ni) begin : p_ev_valid_q
      if (!rst_ni) begin
        ev_q[p].valid <= 1'b0;
      end else begin
        ev_q[p].valid <= events_i[p].valid;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin : p_ev_payload_q
      if (!rst_ni) begin
        ev_q[p].src <= ERR_SRC_ITCM;
        ev_q[p].sev <= SEV_CORRECTED;
        ev_q[p].hart <= '0;
        ev_q[p].addr <= '0;
        ev_q[p].syndrome <= '0;
      end else if (events_i[p].valid) begin
        ev_q[p].src <= events_i[p].src;
        ev_q[p].sev <= events_i[p].sev;
        ev_q[p].hart <= events_i[p].hart;
        ev_q[p].addr <= events_i[p].addr;
        ev_q[p].syndrome <= events_i[p].syndrome;
      end
    end
  end

  // ------------------------------- register block ------------------------------------------
  emu_bank_view_t [NumBanks-1:0] view;
  emu_bank_wr_t [NumBanks-1:0] bank_wr;
  word_t bank_wdata;
  logic [3:0] bank_strb;
  logic [NumBanks-1:0] bank_stale;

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
      .stale_i       (bank_stale)
  );

  // ------------------------------- record banks --------------------------------------------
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
        .stale_o(bank_stale[b])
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

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_err_q
    if (!rst_ni) begin
      err_uncorrected_q <= 1'b0;
      err_fatal_q <= 1'b0;
    end else begin
      err_uncorrected_q <= |ue_bank;
      err_fatal_q <= |fatal_bank;
    end
  end

  assign err_uncorrected_o = err_uncorrected_q;
  assign err_fatal_o = err_fatal_q;

  // ------------------------------- error injection block -----------------------------------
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
      .inj_done_i    (inj_done_i)
  );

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

  // Voter disagreement event (ERR_SRC_EMU_VOTER): not driven until the unit's registers are
  // triplicated.
  assign voter_err_o = '0;

endmodule
