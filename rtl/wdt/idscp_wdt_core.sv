// idscp_wdt_core: core-domain half of the watchdog (clk_core).
// Function: WDT block front end (decode, local error responses, one access at a time through
// the crossing cells), heartbeat block (SET by compute writes, FLAGS from the synchronized
// flags), sticky heartbeat requests towards the always-on domain (no pulse is lost), and the
// expiry events from the always-on domain, collected in sticky bits and presented on err_o one
// per cycle (stage 2 first, then by ascending hart id). While the crossings are in reset
// (xing_up_i low, after a reset of either domain) nothing is presented to them: WDT requests
// wait, heartbeat requests stay pending (those in flight when the crossings enter reset become
// pending again), and an access outstanding when they enter reset (the always-on domain was
// reset) is answered with error.
// Latency: WDT block: response when the read data returns from clk_aon, plus one cycle (a
// decode error answers one cycle after the request); ready is low from an accepted request
// until its response and while xing_up_i is low. Heartbeat block: always ready, response one
// cycle later.
// Handshakes: valid/ready requests, valid-only responses; crossing ports valid only while ready.
`include "idscp_assert.svh"

module idscp_wdt_core #(
    parameter int unsigned NumCmp = 4
) (
    // Core clock and reset
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // Crossings out of reset (clk_core side of the crossing reset, a clk_core flop)
    input  logic                                 xing_up_i,
    // Register bus: watchdog block
    input  logic                                 rb_req_valid_i,
    output logic                                 rb_req_ready_o,
    input  idscp_pkg::rb_req_t                   rb_req_i,
    output logic                                 rb_rsp_valid_o,
    output idscp_pkg::rb_rsp_t                   rb_rsp_o,
    // Register bus: heartbeat block
    input  logic                                 hb_req_valid_i,
    output logic                                 hb_req_ready_o,
    input  idscp_pkg::rb_req_t                   hb_req_i,
    output logic                                 hb_rsp_valid_o,
    output idscp_pkg::rb_rsp_t                   hb_rsp_o,
    // Heartbeat pulses from the fast page (index hart id - 1)
    input  logic                    [NumCmp-1:0] hb_set_i,
    // Register access towards clk_aon and its read data back
    output logic                                 acc_valid_o,
    input  logic                                 acc_ready_i,
    output idscp_wdt_pkg::wdt_acc_t              acc_o,
    input  logic                                 rdata_valid_i,
    input  idscp_pkg::word_t                     rdata_i,
    // Heartbeat requests towards clk_aon (index hart id - 1)
    output logic                                 hb_valid_o,
    input  logic                                 hb_ready_i,
    output logic                    [NumCmp-1:0] hb_o,
    // Expiry events from clk_aon (bit 0 stage 2, bit h stage 1 of hart h)
    input  logic                                 evt_valid_i,
    input  logic                    [  NumCmp:0] evt_i,
    // FLAGS and STATUS levels of the always-on domain, asynchronous (index hart id - 1)
    input  logic                    [NumCmp-1:0] flags_aon_i,
    input  logic                    [NumCmp-1:0] status_aon_i,
    // Stage-1 timeout interrupts (index hart id - 1)
    output logic                    [NumCmp-1:0] timeout_irq_o,
    // Expiry events
    output idscp_pkg::err_event_t                err_o,
    // Voter events: always-on disagreement transfers (from the voter-event crossing), the other
    // core-domain disagreements of this cycle (crossing and reset registers), the event output
    input  logic                                 verr_aon_valid_i,
    input  logic                                 verr_ext_i,
    output idscp_pkg::err_event_t                voter_err_o
);

  import idscp_pkg::*;
  import idscp_regmap_pkg::*;
  import idscp_wdt_pkg::*;

  `IDSCP_STATIC_ASSERT(g_cmp_check, (NumCmp >= 1) && (NumCmp <= idscp_cfg_pkg::MaxCmpHarts),
                       "idscp_wdt_core: NumCmp out of range")

  localparam int unsigned RspW = $bits(rb_rsp_t);
  // Samples kept after a synchronizer: with its output they form the three-sample majority.
  localparam int unsigned HistW = 2;

  // Voter flags, one per register instance.
  typedef enum int unsigned {
    ErrBusy       = 0,
    ErrRspValid   = 1,
    ErrRsp        = 2,
    ErrHbRspValid = 3,
    ErrHbRsp      = 4,
    ErrHbPend     = 5,
    ErrHbFly      = 6,
    ErrEvt        = 7,
    ErrErrEvt     = 8,
    ErrFlagsHist  = 9,
    ErrStatusHist = 10,
    ErrVoterEvt   = 11,
    NumErr        = 12
  } err_idx_e;

  logic [NumErr-1:0] err_reg;

  function automatic logic [NumCmp-1:0] maj3(logic [NumCmp-1:0] a, logic [NumCmp-1:0] b,
                                             logic [NumCmp-1:0] c);
    return (a & b) | (a & c) | (b & c);
  endfunction

  // ------------------------------- FLAGS and STATUS levels -------------------------------
  // Each bit is an independent level: a two-flop synchronizer per bit, then the majority of the
  // last three samples, so that one flipped synchronizer stage (one wrong sample) changes
  // neither the heartbeat FLAGS read nor timeout_irq_o. A level held for at least three clk_core
  // samples is taken one cycle after the synchronizer shows it (a flip next to the change moves
  // that by one cycle either way).
  logic [NumCmp-1:0] flags_sync;
  logic [NumCmp-1:0] flags_hist0_q;
  logic [NumCmp-1:0] flags_hist1_q;
  logic [NumCmp-1:0] flags_seen;
  logic [NumCmp-1:0] status_sync;
  logic [NumCmp-1:0] status_hist0_q;
  logic [NumCmp-1:0] status_hist1_q;

  idscp_sync #(
      .Width     (NumCmp),
      .ResetValue('0)
  ) u_sync_flags (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (flags_aon_i),
      .q_o   (flags_sync)
  );

  idscp_tmr_reg #(
      .Width(HistW * NumCmp)
  ) u_flags_hist_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   ({flags_hist0_q, flags_sync}),
      .q_o   ({flags_hist1_q, flags_hist0_q}),
      .err_o (err_reg[ErrFlagsHist])
  );

  assign flags_seen = maj3(flags_sync, flags_hist0_q, flags_hist1_q);

  idscp_sync #(
      .Width     (NumCmp),
      .ResetValue('0)
  ) u_sync_status (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (status_aon_i),
      .q_o   (status_sync)
  );

  idscp_tmr_reg #(
      .Width(HistW * NumCmp)
  ) u_status_hist_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   ({status_hist0_q, status_sync}),
      .q_o   ({status_hist1_q, status_hist0_q}),
      .err_o (err_reg[ErrStatusHist])
  );

  assign timeout_irq_o = maj3(status_sync, status_hist0_q, status_hist1_q);

  // ------------------------------- WDT block -----------------------------------------------
  logic [RegBlockBits-1:RegIdxLsb] reg_offset;
  logic [RegIdxW-1:0] reg_idx;
  logic offset_valid;
  logic kick_denied;
  logic decode_err;
  logic accept;
  logic drop;
  logic busy_q;
  logic rsp_valid_q;
  rb_rsp_t rsp_q;

  assign reg_offset = rb_req_i.addr[RegBlockBits-1:RegIdxLsb];
  assign reg_idx = reg_offset[RegAreaLsb-1:RegIdxLsb];
  assign offset_valid = (reg_offset[RegBlockBits-1:RegAreaLsb]
                         == WDT_CTRL[RegBlockBits-1:RegAreaLsb])
                        && (int'(reg_idx) < int'(NumWdtRegs));
  // KICK is reachable only by the control core.
  assign kick_denied = (reg_idx == WDT_REG_KICK) && (rb_req_i.master != RB_MST_CC);
  assign decode_err = !offset_valid || kick_denied;

  // One access at a time; the forward cell must be free so that the access is taken at once,
  // and out of reset (a cell in reset shows ready but would lose the access).
  assign rb_req_ready_o = !busy_q && acc_ready_i && xing_up_i;
  assign accept = rb_req_valid_i && rb_req_ready_o;
  // The crossings enter reset with an access outstanding only when the always-on domain is reset
  // (a core reset resets this half as well): its read data will never return.
  assign drop = busy_q && !xing_up_i;

  assign acc_valid_o = accept && !decode_err;
  always_comb begin : p_acc
    acc_o.write = rb_req_i.write;
    acc_o.idx   = wdt_reg_e'(reg_idx);
    acc_o.strb  = rb_req_i.strb;
    acc_o.wdata = rb_req_i.wdata;
  end

  logic unused_req_fields;
  assign unused_req_fields = ^{
    rb_req_i.hart,
    rb_req_i.addr[AddrW-1:RegBlockBits],
    rb_req_i.addr[1:0],
    hb_req_i.addr[AddrW-1:RegBlockBits],
    hb_req_i.addr[1:0],
    hb_req_i.strb,
    hb_req_i.wdata
  };

  logic busy_d;
  logic rsp_valid_d;
  rb_rsp_t rsp_d;

  always_comb begin : p_wdt
    busy_d = busy_q;
    if (acc_valid_o) begin
      busy_d = 1'b1;
    end else if (rdata_valid_i || drop) begin
      busy_d = 1'b0;
    end
    rsp_valid_d = (accept && decode_err) || rdata_valid_i || drop;
    rsp_d.error = (accept && decode_err) || drop;
    rsp_d.rdata = rdata_valid_i ? rdata_i : '0;
  end

  idscp_tmr_reg #(
      .Width(1)
  ) u_busy_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (busy_d),
      .q_o   (busy_q),
      .err_o (err_reg[ErrBusy])
  );

  idscp_tmr_reg #(
      .Width(1)
  ) u_rsp_valid_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (rsp_valid_d),
      .q_o   (rsp_valid_q),
      .err_o (err_reg[ErrRspValid])
  );

  idscp_tmr_reg #(
      .Width(RspW)
  ) u_rsp_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (rsp_d),
      .q_o   (rsp_q),
      .err_o (err_reg[ErrRsp])
  );

  assign rb_rsp_valid_o = rsp_valid_q;
  assign rb_rsp_o = rsp_q;

  // ------------------------------- heartbeat block -----------------------------------------
  logic [RegBlockBits-1:0] hb_offset;
  logic hb_set_sel;
  logic hb_flags_sel;
  logic [NumCmp-1:0] hb_wr_set;
  logic hb_rsp_valid_q;
  rb_rsp_t hb_rsp_d;
  rb_rsp_t hb_rsp_q;

  assign hb_req_ready_o = 1'b1;
  assign hb_offset = {hb_req_i.addr[RegBlockBits-1:2], 2'b00};
  assign hb_set_sel = (hb_offset == HEARTBEAT_SET);
  assign hb_flags_sel = (hb_offset == HEARTBEAT_FLAGS);

  // Only a compute hart sets a flag, its own one (from the master id, not the data).
  always_comb begin : p_hb_wr_set
    hb_wr_set = '0;
    if (hb_req_valid_i && hb_req_i.write && hb_set_sel && (hb_req_i.master == RB_MST_CMP)) begin
      for (int unsigned h = 1; h <= NumCmp; h++) begin
        if (hb_req_i.hart == hart_id_t'(h)) begin
          hb_wr_set[h-1] = 1'b1;
        end
      end
    end
  end

  always_comb begin : p_hb_read
    hb_rsp_d = '0;
    if (hb_req_valid_i && !hb_req_i.write && hb_flags_sel) begin
      hb_rsp_d.rdata[NumCmp:1] = flags_seen;
    end
    hb_rsp_d.error = hb_req_valid_i && !(hb_set_sel || hb_flags_sel);
  end

  idscp_tmr_reg #(
      .Width(1)
  ) u_hb_rsp_valid_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (hb_req_valid_i),
      .q_o   (hb_rsp_valid_q),
      .err_o (err_reg[ErrHbRspValid])
  );

  // Only the error bit and the flag bits of the response can be non-zero.
  logic [NumCmp-1:0] hb_rsp_flags_q;
  logic hb_rsp_error_q;

  idscp_tmr_reg #(
      .Width(NumCmp + 1)
  ) u_hb_rsp_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   ({hb_rsp_d.error, hb_rsp_d.rdata[NumCmp:1]}),
      .q_o   ({hb_rsp_error_q, hb_rsp_flags_q}),
      .err_o (err_reg[ErrHbRsp])
  );

  always_comb begin : p_hb_rsp_q
    hb_rsp_q = '0;
    hb_rsp_q.error = hb_rsp_error_q;
    hb_rsp_q.rdata[NumCmp:1] = hb_rsp_flags_q;
  end

  logic unused_hb_rsp_d;
  assign unused_hb_rsp_d = ^{hb_rsp_d.rdata[31:NumCmp+1], hb_rsp_d.rdata[0]};

  assign hb_rsp_valid_o = hb_rsp_valid_q;
  assign hb_rsp_o = hb_rsp_q;

  // ------------------------------- sticky heartbeat requests -------------------------------
  // A request stays set until the crossing takes it; pulses of the cycle it is taken stay. The
  // bits sent are kept until the cell is ready again (the always-on side took them). When the
  // crossing enters reset first (the always-on domain was reset, possibly before it took them,
  // and xing_up_i falls only 2 to 3 cycles later) they return to the pending bits and are sent
  // again after the reset: a flag set twice is the same flag.
  logic [NumCmp-1:0] hb_pend_d;
  logic [NumCmp-1:0] hb_pend_q;
  logic [NumCmp-1:0] hb_fly_d;
  logic [NumCmp-1:0] hb_fly_q;

  assign hb_valid_o = (hb_pend_q != '0) && hb_ready_i && xing_up_i;
  assign hb_o = hb_pend_q;

  always_comb begin : p_hb_pend
    hb_pend_d = (hb_valid_o ? '0 : hb_pend_q) | hb_set_i | hb_wr_set;
    if (!xing_up_i) begin
      hb_pend_d |= hb_fly_q;
    end
  end

  always_comb begin : p_hb_fly
    if (!xing_up_i) begin
      hb_fly_d = '0;
    end else if (hb_valid_o) begin
      hb_fly_d = hb_pend_q;
    end else if (hb_ready_i) begin
      hb_fly_d = '0;
    end else begin
      hb_fly_d = hb_fly_q;
    end
  end

  idscp_tmr_reg #(
      .Width(NumCmp)
  ) u_hb_pend_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (hb_pend_d),
      .q_o   (hb_pend_q),
      .err_o (err_reg[ErrHbPend])
  );

  idscp_tmr_reg #(
      .Width(NumCmp)
  ) u_hb_fly_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (hb_fly_d),
      .q_o   (hb_fly_q),
      .err_o (err_reg[ErrHbFly])
  );

  // ------------------------------- expiry events -------------------------------------------
  // Sticky per kind and hart; the lowest set bit leaves first (bit 0: stage 2).
  logic [NumCmp:0] evt_d;
  logic [NumCmp:0] evt_q;
  logic [NumCmp:0] evt_pick;
  err_event_t err_d;
  err_event_t err_q;

  always_comb begin : p_evt_pick
    evt_pick = evt_q & ~(evt_q - 1'b1);
  end

  always_comb begin : p_evt
    evt_d = evt_q & ~evt_pick;
    if (evt_valid_i) begin
      evt_d |= evt_i;
    end
  end

  always_comb begin : p_err
    err_d = '0;
    if (evt_pick[EvtStage2Bit]) begin
      err_d.valid = 1'b1;
      err_d.src   = ERR_SRC_WDT;
      err_d.sev   = SEV_FATAL;
      err_d.hart  = CtrlHartId;
    end else begin
      for (int unsigned h = 1; h <= NumCmp; h++) begin
        if (evt_pick[h]) begin
          err_d.valid = 1'b1;
          err_d.src   = ERR_SRC_WDT;
          err_d.sev   = SEV_UNCORRECTED;
          err_d.hart  = hart_id_t'(h);
        end
      end
    end
  end

  idscp_tmr_reg #(
      .Width(NumCmp + 1)
  ) u_evt_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (evt_d),
      .q_o   (evt_q),
      .err_o (err_reg[ErrEvt])
  );

  // The source of every event is ERR_SRC_WDT, address and syndrome are 0: only valid, severity
  // and hart are stored.
  localparam int unsigned ErrStoreW = 1 + $bits(err_sev_e) + $bits(hart_id_t);
  logic err_valid_q;
  err_sev_e err_sev_q;
  hart_id_t err_hart_q;

  idscp_tmr_reg #(
      .Width(ErrStoreW)
  ) u_err_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   ({err_d.valid, err_d.sev, err_d.hart}),
      .q_o   ({err_valid_q, err_sev_q, err_hart_q}),
      .err_o (err_reg[ErrErrEvt])
  );

  always_comb begin : p_err_q
    err_q = '0;
    err_q.valid = err_valid_q;
    err_q.src = err_valid_q ? ERR_SRC_WDT : err_src_e'('0);
    err_q.sev = err_sev_q;
    err_q.hart = err_hart_q;
  end

  logic unused_err_d;
  assign unused_err_d = ^{err_d.src, err_d.addr, err_d.syndrome};

  assign err_o = err_q;

  // ------------------------------- voter events ------------------------------------------
  // One event per cycle in which a core-domain register disagrees, and one per transfer of the
  // always-on disagreement flag (a transfer in a cycle with a core-domain disagreement gives one
  // event for both), from a triplicated flop. The event register's own disagreement is folded
  // into the next cycle's event.
  logic verr_any;
  logic voter_valid_q;

  assign verr_any = (|err_reg) || verr_ext_i || verr_aon_valid_i;

  idscp_tmr_reg #(
      .Width(1)
  ) u_voter_evt_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (verr_any),
      .q_o   (voter_valid_q),
      .err_o (err_reg[ErrVoterEvt])
  );

  always_comb begin : p_voter_err
    voter_err_o = '0;
    voter_err_o.valid = voter_valid_q;
    voter_err_o.src = ERR_SRC_WDT_VOTER;
    voter_err_o.sev = SEV_CORRECTED;
  end

  // ------------------------------- assertions ----------------------------------------------
  `IDSCP_ASSERT_HANDSHAKE(a_rb_handshake, rb_req_valid_i, rb_req_ready_o, rb_req_i, clk_i, rst_ni)
  `IDSCP_ASSERT_HANDSHAKE(a_hb_handshake, hb_req_valid_i, hb_req_ready_o, hb_req_i, clk_i, rst_ni)
  // Request/acknowledge protocol of the access crossing: one access in flight, its read data
  // returns only while it is in flight, and the forward cell takes an access at once.
  `IDSCP_ASSERT_IMPLY(a_acc_taken, acc_valid_o, acc_ready_i && !busy_q, clk_i, rst_ni)
  `IDSCP_ASSERT_IMPLY(a_rdata_in_flight, rdata_valid_i, busy_q, clk_i, rst_ni)
  `IDSCP_ASSERT_IMPLY(a_hb_valid_ready, hb_valid_o, hb_ready_i, clk_i, rst_ni)
  // Nothing crosses while the crossings are in reset, and nothing returns from them then.
  `IDSCP_ASSERT_IMPLY(a_acc_xing_up, acc_valid_o, xing_up_i, clk_i, rst_ni)
  `IDSCP_ASSERT_IMPLY(a_hb_xing_up, hb_valid_o, xing_up_i, clk_i, rst_ni)
  // Heartbeats in flight when the crossings enter reset are pending again.
  `IDSCP_ASSERT(a_hb_fly_kept, !xing_up_i |=> ((hb_pend_q & $past(hb_fly_q)) == $past(hb_fly_q)),
                clk_i, rst_ni)
  `IDSCP_ASSERT_IMPLY(a_rdata_xing_up, rdata_valid_i, xing_up_i, clk_i, rst_ni)
  `IDSCP_ASSERT_IMPLY(a_evt_xing_up, evt_valid_i, xing_up_i, clk_i, rst_ni)
  // An access outstanding when the crossings enter reset is answered with error at once.
  `IDSCP_ASSERT(a_drop_answered, drop |=> rb_rsp_valid_o && rb_rsp_o.error && !busy_q, clk_i,
                rst_ni)
  `IDSCP_ASSERT_ONEHOT0(a_evt_pick_onehot, evt_pick, clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(a_rsp_valid_known, rb_rsp_valid_o, clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(a_err_valid_known, err_o.valid, clk_i, rst_ni)

`ifndef SYNTHESIS
  // Every accepted WDT request gets exactly one response: at most one is outstanding (a check
  // counter, not part of the design).
  logic [1:0] outstanding_q;
  logic unused_outstanding_err;
  idscp_tmr_reg #(
      .Width(2)
  ) u_chk_outstanding_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (outstanding_q + 2'(accept) - 2'(rb_rsp_valid_o)),
      .q_o   (outstanding_q),
      .err_o (unused_outstanding_err)
  );
  `IDSCP_ASSERT(a_rsp_after_req, rb_rsp_valid_o |-> (outstanding_q == 2'd1), clk_i, rst_ni)
  `IDSCP_ASSERT(a_one_outstanding, outstanding_q <= 2'd1, clk_i, rst_ni)
`endif

endmodule
