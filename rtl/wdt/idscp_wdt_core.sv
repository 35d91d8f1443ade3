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
    // Synchronized flags (index hart id - 1)
    input  logic                    [NumCmp-1:0] flags_sync_i,
    // Expiry events
    output idscp_pkg::err_event_t                err_o
);

  import idscp_pkg::*;
  import idscp_regmap_pkg::*;
  import idscp_wdt_pkg::*;

  `IDSCP_STATIC_ASSERT(g_cmp_check, (NumCmp >= 1) && (NumCmp <= idscp_cfg_pkg::MaxCmpHarts),
                       "idscp_wdt_core: NumCmp out of range")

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

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_wdt_q
    if (!rst_ni) begin
      busy_q <= 1'b0;
      rsp_valid_q <= 1'b0;
      rsp_q <= '0;
    end else begin
      if (acc_valid_o) begin
        busy_q <= 1'b1;
      end else if (rdata_valid_i || drop) begin
        busy_q <= 1'b0;
      end
      rsp_valid_q <= (accept && decode_err) || rdata_valid_i || drop;
      rsp_q.error <= (accept && decode_err) || drop;
      rsp_q.rdata <= rdata_valid_i ? rdata_i : '0;
    end
  end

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
      hb_rsp_d.rdata[NumCmp:1] = flags_sync_i;
    end
    hb_rsp_d.error = hb_req_valid_i && !(hb_set_sel || hb_flags_sel);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_hb_rsp_q
    if (!rst_ni) begin
      hb_rsp_valid_q <= 1'b0;
      hb_rsp_q <= '0;
    end else begin
      hb_rsp_valid_q <= hb_req_valid_i;
      hb_rsp_q <= hb_rsp_d;
    end
  end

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

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_hb_pend_q
    if (!rst_ni) begin
      hb_pend_q <= '0;
      hb_fly_q  <= '0;
    end else begin
      hb_pend_q <= hb_pend_d;
      hb_fly_q  <= hb_fly_d;
    end
  end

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

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_evt_q
    if (!rst_ni) begin
      evt_q <= '0;
      err_q <= '0;
    end else begin
      evt_q <= evt_d;
      err_q <= err_d;
    end
  end

  assign err_o = err_q;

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
  // Every accepted WDT request gets exactly one response: at most one is outstanding.
  int unsigned outstanding_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_outstanding_q
    if (!rst_ni) begin
      outstanding_q <= 0;
    end else begin
      outstanding_q <= outstanding_q + 32'(accept) - 32'(rb_rsp_valid_o);
    end
  end
  `IDSCP_ASSERT(a_rsp_after_req, rb_rsp_valid_o |-> (outstanding_q == 1), clk_i, rst_ni)
  `IDSCP_ASSERT(a_one_outstanding, outstanding_q <= 1, clk_i, rst_ni)
`endif

endmodule
