// idscp_wdt_aon: always-on half of the watchdog (clk_aon).
// Function: CTRL, STAGE1, STAGE2, MONITOR, FLAGS, STATUS and RESET_CAUSE, the period counter, the
// expiries and the reset request. A register access from the core domain executes at the edge
// at which it is presented; its response goes to the return crossing at that edge, or waits in
// a response register until the crossing is free. A kick restarts the count and clears the
// flags; stage-1 expiry sets STATUS bit h of every monitored hart h without its flag, stage-2
// expiry sets STATUS bit 31, records RESET_CAUSE and raises reset_req_o, which falls when the
// core domain is seen in reset (core_up_i low; RESET_CAUSE counts the watchdog reset then). A
// kick and an expiry in the same cycle: the expiry stands and the kick restarts the count.
// Expiries are collected as sticky event bits for the event crossing (discarded while the core
// domain is in reset); heartbeats from the core domain set flags.
// Latency: access executes at the edge at which it is presented; reset_req_o falls at the edge
// after core_up_i is seen low. Handshakes: valid/ready towards the crossing cells; valid is
// raised only while ready.
`include "idscp_assert.svh"

module idscp_wdt_aon #(
    parameter int unsigned NumCmp = 4
) (
    // Always-on clock and reset
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // Core domain and crossings out of reset, as seen in clk_aon (changes at clk_aon edges)
    input  logic                                 core_up_i,
    // Register access from the core domain and its read data back
    input  logic                                 acc_valid_i,
    output logic                                 acc_ready_o,
    input  idscp_wdt_pkg::wdt_acc_t              acc_i,
    output logic                                 rdata_valid_o,
    input  logic                                 rdata_ready_i,
    output idscp_pkg::word_t                     rdata_o,
    // Heartbeat requests (bit h - 1: hart h)
    input  logic                                 hb_valid_i,
    input  logic                    [NumCmp-1:0] hb_i,
    // Expiry events (bit 0 stage 2, bit h stage 1 of hart h)
    output logic                                 evt_valid_o,
    input  logic                                 evt_ready_i,
    output logic                    [  NumCmp:0] evt_o,
    // Levels for the core domain (bit h - 1: hart h)
    output logic                    [NumCmp-1:0] flags_o,
    output logic                    [NumCmp-1:0] status_o,
    // Reset request of the core domain
    output logic                                 reset_req_o,
    // Voter events: the other always-on disagreements of this cycle (crossing and reset
    // registers), and the sticky disagreement flag towards the voter-event crossing
    input  logic                                 verr_ext_i,
    output logic                                 verr_valid_o,
    input  logic                                 verr_ready_i
);

  import idscp_pkg::*;
  import idscp_wdt_pkg::*;

  `IDSCP_STATIC_ASSERT(g_cmp_check, (NumCmp >= 1) && (NumCmp <= idscp_cfg_pkg::MaxCmpHarts),
                       "idscp_wdt_aon: NumCmp out of range")

  typedef logic [NumCmp:1] hart_mask_t;

  localparam word_t CountMax = '1;
  localparam word_t CountReset = '0;

  function automatic word_t apply_strb(word_t old_value, word_t new_value, logic [3:0] strb);
    word_t result;
    for (int b = 0; b < 4; b++) begin
      result[8*b+:8] = strb[b] ? new_value[8*b+:8] : old_value[8*b+:8];
    end
    return result;
  endfunction

  // ------------------------------- registers -----------------------------------------------
  logic enable_d;
  logic enable_q;
  logic lock_d;
  logic lock_q;
  word_t stage1_d;
  word_t stage1_q;
  word_t stage2_d;
  word_t stage2_q;
  hart_mask_t monitor_d;
  hart_mask_t monitor_q;
  hart_mask_t flags_d;
  hart_mask_t flags_q;
  hart_mask_t status_d;
  hart_mask_t status_q;
  logic stage2_st_d;
  logic stage2_st_q;
  word_t count_d;
  word_t count_q;
  logic s1_done_d;
  logic s1_done_q;
  logic s2_done_d;
  logic s2_done_q;
  logic reset_req_d;
  logic reset_req_q;
  logic cause_s2_d;
  logic cause_s2_q;
  hart_mask_t cause_missed_d;
  hart_mask_t cause_missed_q;
  logic [CauseCountW-1:0] cause_count_d;
  logic [CauseCountW-1:0] cause_count_q;
  logic [NumCmp:0] evt_pend_d;
  logic [NumCmp:0] evt_pend_q;
  // Response of an executed access that the return crossing could not take yet.
  logic rsp_hold_d;
  logic rsp_hold_q;
  word_t rsp_hold_data_q;
  // Always-on voter disagreement not yet handed to the voter-event crossing.
  logic verr_pend_d;
  logic verr_pend_q;

  // ------------------------------- access execution ----------------------------------------
  logic exec;
  logic exec_wr;
  logic cfg_wr;
  logic kick;
  word_t w1c_mask;
  word_t cause_w1c_mask;

  // The next access arrives only after the core half has received the previous response, so
  // the response register is free whenever an access is presented (a_rsp_hold_free).
  assign acc_ready_o = !rsp_hold_q;
  assign exec = acc_valid_i && acc_ready_o;
  assign exec_wr = exec && acc_i.write;
  // With lock set the configuration is read only until reset.
  assign cfg_wr = exec_wr && !lock_q;
  assign kick = exec_wr && (acc_i.idx == WDT_REG_KICK);

  always_comb begin : p_w1c_mask
    for (int b = 0; b < 4; b++) begin
      w1c_mask[8*b+:8] = acc_i.strb[b] ? acc_i.wdata[8*b+:8] : 8'h00;
    end
    cause_w1c_mask = w1c_mask;
    if (!(exec_wr && (acc_i.idx == WDT_REG_STATUS))) begin
      w1c_mask = '0;
    end
    if (!(exec_wr && (acc_i.idx == WDT_REG_RESET_CAUSE))) begin
      cause_w1c_mask = '0;
    end
  end

  always_comb begin : p_config
    enable_d  = enable_q;
    lock_d    = lock_q;
    stage1_d  = stage1_q;
    stage2_d  = stage2_q;
    monitor_d = monitor_q;
    if (cfg_wr) begin
      unique case (acc_i.idx)
        WDT_REG_CTRL: begin
          if (acc_i.strb[0]) begin
            enable_d = acc_i.wdata[CtrlEnableBit];
            lock_d   = acc_i.wdata[CtrlLockBit];
          end
        end
        WDT_REG_STAGE1: stage1_d = apply_strb(stage1_q, acc_i.wdata, acc_i.strb);
        WDT_REG_STAGE2: stage2_d = apply_strb(stage2_q, acc_i.wdata, acc_i.strb);
        WDT_REG_MONITOR: begin
          if (acc_i.strb[0]) begin
            monitor_d = acc_i.wdata[NumCmp:1];
          end
        end
        default: ;
      endcase
    end
  end

  // ------------------------------- counter and expiries ------------------------------------
  logic s1_expire;
  logic s2_expire;
  hart_mask_t timeouts;

  assign s1_expire = enable_q && !s1_done_q && (count_q == stage1_q);
  assign s2_expire = enable_q && !s2_done_q && (count_q == stage2_q);
  // Flags of the expiry cycle, before a kick at the same edge clears them.
  assign timeouts  = s1_expire ? (monitor_q & ~flags_q) : '0;

  // Held at 0 while disabled; a kick restarts from 0; saturates at all ones.
  always_comb begin : p_count
    if (!enable_q || kick) begin
      count_d = '0;
    end else if (count_q != CountMax) begin
      count_d = count_q + 1'b1;
    end else begin
      count_d = count_q;
    end
  end

  // Each stage expires once per period; a kick at the expiry edge opens a new period.
  always_comb begin : p_done
    if (!enable_q || kick) begin
      s1_done_d = 1'b0;
      s2_done_d = 1'b0;
    end else begin
      s1_done_d = s1_done_q || s1_expire;
      s2_done_d = s2_done_q || s2_expire;
    end
  end

  // Hardware sets win over a W1C at the same edge.
  always_comb begin : p_status
    status_d = (status_q & ~w1c_mask[NumCmp:1]) | timeouts;
    stage2_st_d = (stage2_st_q && !w1c_mask[StatusStage2Bit]) || s2_expire;
  end

  // The request is held until the core domain is seen in reset; while it is in reset already, a
  // stage-2 expiry raises no request.
  logic reset_taken;
  assign reset_taken = reset_req_q && !core_up_i;

  always_comb begin : p_reset_req
    reset_req_d = core_up_i && (reset_req_q || s2_expire);
  end

  // RESET_CAUSE: stage-2 expiry, the monitored harts without their flag at that expiry, and the
  // saturating count of requests answered by a core reset. A count at the clearing edge gives 1.
  logic cause_count_clr;
  logic cause_count_max;
  assign cause_count_clr = (cause_w1c_mask[CauseCountLsb+:CauseCountW] != '0);
  assign cause_count_max = (cause_count_q == '1);

  always_comb begin : p_cause
    cause_s2_d = (cause_s2_q && !cause_w1c_mask[CauseStage2Bit]) || s2_expire;
    cause_missed_d = cause_missed_q & ~cause_w1c_mask[NumCmp:1];
    if (s2_expire) begin
      cause_missed_d |= monitor_q & ~flags_q;
    end
    if (cause_count_clr) begin
      cause_count_d = CauseCountW'(reset_taken);
    end else if (reset_taken && !cause_count_max) begin
      cause_count_d = cause_count_q + 1'b1;
    end else begin
      cause_count_d = cause_count_q;
    end
  end

  // A heartbeat arriving at the kick edge belongs to the new period.
  always_comb begin : p_flags
    flags_d = kick ? '0 : flags_q;
    if (hb_valid_i) begin
      flags_d |= hb_i;
    end
  end

  // Sticky event bits: the bits sent at an edge clear, new expiries of that edge stay. While the
  // core domain is in reset its error records are reset too: nothing is collected or sent.
  logic evt_send;
  assign evt_valid_o = (evt_pend_q != '0) && evt_ready_i && core_up_i;
  assign evt_send = evt_valid_o;
  assign evt_o = evt_pend_q;

  always_comb begin : p_evt
    evt_pend_d = evt_send ? '0 : evt_pend_q;
    evt_pend_d[EvtStage2Bit] = evt_pend_d[EvtStage2Bit] || s2_expire;
    evt_pend_d[NumCmp:1] = evt_pend_d[NumCmp:1] | timeouts;
    if (!core_up_i) begin
      evt_pend_d = '0;
    end
  end

  // ------------------------------- read data -----------------------------------------------
  word_t rdata_d;

  always_comb begin : p_read
    rdata_d = '0;
    if (exec && !acc_i.write) begin
      unique case (acc_i.idx)
        WDT_REG_CTRL: begin
          rdata_d[CtrlEnableBit] = enable_q;
          rdata_d[CtrlLockBit]   = lock_q;
        end
        WDT_REG_STAGE1: rdata_d = stage1_q;
        WDT_REG_STAGE2: rdata_d = stage2_q;
        WDT_REG_MONITOR: rdata_d[NumCmp:1] = monitor_q;
        WDT_REG_FLAGS: rdata_d[NumCmp:1] = flags_q;
        WDT_REG_STATUS: begin
          rdata_d[NumCmp:1] = status_q;
          rdata_d[StatusStage2Bit] = stage2_st_q;
        end
        WDT_REG_RESET_CAUSE: begin
          rdata_d[NumCmp:1] = cause_missed_q;
          rdata_d[CauseCountLsb+:CauseCountW] = cause_count_q;
          rdata_d[CauseStage2Bit] = cause_s2_q;
        end
        default: ;
      endcase
    end
  end

  // The return cell captures the read data at the execution edge when it is free, otherwise
  // from the response register as soon as it is free. The register is cleared while the
  // crossing is in reset (the core half has dropped the access), and nothing is offered to the
  // cell then.
  assign rdata_valid_o = (exec || rsp_hold_q) && rdata_ready_i && core_up_i;
  assign rdata_o = rsp_hold_q ? rsp_hold_data_q : rdata_d;

  always_comb begin : p_rsp_hold
    rsp_hold_d = rsp_hold_q;
    if (rdata_ready_i) begin
      rsp_hold_d = 1'b0;
    end else if (exec) begin
      rsp_hold_d = 1'b1;
    end
    if (!core_up_i) begin
      rsp_hold_d = 1'b0;
    end
  end

  // ------------------------------- voter events ------------------------------------------
  // Any disagreement of an always-on register sets the sticky flag; the crossing takes it in the
  // same cycle when it is free (one event in clk_core per transfer), otherwise it waits in the
  // flag, where later disagreements merge with it. The flag's own disagreement sets it as well.
  // Nothing is handed over while the crossing is in reset: the flag is kept and sent afterwards.
  logic verr_any;
  logic verr_send;

  assign verr_valid_o = (verr_pend_q || verr_any) && verr_ready_i && core_up_i;
  assign verr_send = verr_valid_o;
  assign verr_pend_d = (verr_pend_q || verr_any) && !verr_send;

  // ------------------------------- registers (triplicated) --------------------------------
  // One idscp_tmr_reg per register; ErrXxx indexes its disagreement flag.
  typedef enum int unsigned {
    ErrEnable = 0,
    ErrLock,
    ErrStage1,
    ErrStage2,
    ErrMonitor,
    ErrFlags,
    ErrStatus,
    ErrStage2St,
    ErrCount,
    ErrS1Done,
    ErrS2Done,
    ErrResetReq,
    ErrCauseS2,
    ErrCauseMissed,
    ErrCauseCount,
    ErrEvtPend,
    ErrRspHold,
    ErrRspHoldData,
    ErrVerrPend
  } err_idx_e;

  localparam int unsigned NumErr = 19;

  logic [NumErr-1:0] err_reg;

  // CTRL.enable.
  idscp_tmr_reg #(
      .Width(1)
  ) u_enable_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (enable_d),
      .q_o   (enable_q),
      .err_o (err_reg[ErrEnable])
  );

  // CTRL.lock: set only, cleared by rst_aon_ni.
  idscp_tmr_reg #(
      .Width(1)
  ) u_lock_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (lock_d || lock_q),
      .q_o   (lock_q),
      .err_o (err_reg[ErrLock])
  );

  idscp_tmr_reg #(
      .Width     ($bits(word_t)),
      .ResetValue(Stage1Reset)
  ) u_stage1_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (stage1_d),
      .q_o   (stage1_q),
      .err_o (err_reg[ErrStage1])
  );

  idscp_tmr_reg #(
      .Width     ($bits(word_t)),
      .ResetValue(Stage2Reset)
  ) u_stage2_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (stage2_d),
      .q_o   (stage2_q),
      .err_o (err_reg[ErrStage2])
  );

  idscp_tmr_reg #(
      .Width(NumCmp)
  ) u_monitor_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (monitor_d),
      .q_o   (monitor_q),
      .err_o (err_reg[ErrMonitor])
  );

  idscp_tmr_reg #(
      .Width(NumCmp)
  ) u_flags_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (flags_d),
      .q_o   (flags_q),
      .err_o (err_reg[ErrFlags])
  );

  idscp_tmr_reg #(
      .Width(NumCmp)
  ) u_status_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (status_d),
      .q_o   (status_q),
      .err_o (err_reg[ErrStatus])
  );

  idscp_tmr_reg #(
      .Width(1)
  ) u_stage2_st_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (stage2_st_d),
      .q_o   (stage2_st_q),
      .err_o (err_reg[ErrStage2St])
  );

  idscp_tmr_reg #(
      .Width     ($bits(word_t)),
      .ResetValue(CountReset)
  ) u_count_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (count_d),
      .q_o   (count_q),
      .err_o (err_reg[ErrCount])
  );

  idscp_tmr_reg #(
      .Width(1)
  ) u_s1_done_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (s1_done_d),
      .q_o   (s1_done_q),
      .err_o (err_reg[ErrS1Done])
  );

  idscp_tmr_reg #(
      .Width(1)
  ) u_s2_done_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (s2_done_d),
      .q_o   (s2_done_q),
      .err_o (err_reg[ErrS2Done])
  );

  idscp_tmr_reg #(
      .Width(1)
  ) u_reset_req_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (reset_req_d),
      .q_o   (reset_req_q),
      .err_o (err_reg[ErrResetReq])
  );

  idscp_tmr_reg #(
      .Width(1)
  ) u_cause_s2_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (cause_s2_d),
      .q_o   (cause_s2_q),
      .err_o (err_reg[ErrCauseS2])
  );

  idscp_tmr_reg #(
      .Width(NumCmp)
  ) u_cause_missed_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (cause_missed_d),
      .q_o   (cause_missed_q),
      .err_o (err_reg[ErrCauseMissed])
  );

  idscp_tmr_reg #(
      .Width(CauseCountW)
  ) u_cause_count_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (cause_count_d),
      .q_o   (cause_count_q),
      .err_o (err_reg[ErrCauseCount])
  );

  idscp_tmr_reg #(
      .Width(NumCmp + 1)
  ) u_evt_pend_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (evt_pend_d),
      .q_o   (evt_pend_q),
      .err_o (err_reg[ErrEvtPend])
  );

  idscp_tmr_reg #(
      .Width(1)
  ) u_rsp_hold_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (rsp_hold_d),
      .q_o   (rsp_hold_q),
      .err_o (err_reg[ErrRspHold])
  );

  // datapath: loaded with the response it holds.
  idscp_tmr_reg #(
      .Width($bits(word_t))
  ) u_rsp_hold_data_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (exec && !rdata_ready_i),
      .d_i   (rdata_d),
      .q_o   (rsp_hold_data_q),
      .err_o (err_reg[ErrRspHoldData])
  );

  idscp_tmr_reg #(
      .Width(1)
  ) u_verr_pend_q (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .d_i   (verr_pend_d),
      .q_o   (verr_pend_q),
      .err_o (err_reg[ErrVerrPend])
  );

  assign verr_any = (|err_reg) || verr_ext_i;

  assign flags_o = flags_q;
  assign status_o = status_q;
  assign reset_req_o = reset_req_q;

  // ------------------------------- assertions ----------------------------------------------
  // Kick and expiry at the same edge: the expiry's status, events and reset request are raised
  // and the count restarts from 0.
  // With the core domain in reset the events and the request are not raised (checked below).
`ifndef SYNTHESIS
  // The time-outs t of the expiry edge are recorded in STATUS and in the event bits.
  function automatic logic s1_raised(hart_mask_t t);
    return ((status_q & t) == t) && ((evt_pend_q[NumCmp:1] & t) == t);
  endfunction
  logic s2_raised;
  assign s2_raised = reset_req_q && stage2_st_q && cause_s2_q && evt_pend_q[EvtStage2Bit];
`endif
  `IDSCP_ASSERT(a_kick_expiry_s1,
                (kick && s1_expire && core_up_i) |=> (count_q == '0) && !s1_done_q && s1_raised(
                $past(timeouts)), clk_i, rst_ni)
  `IDSCP_ASSERT(a_kick_expiry_s2,
                (kick && s2_expire && core_up_i) |=> (count_q == '0) && !s2_done_q && s2_raised,
                clk_i, rst_ni)
  `IDSCP_ASSERT(a_kick_clears_flags, kick |=> ((flags_q & ~$past(hb_valid_i ? hb_i : '0)) == '0),
                clk_i, rst_ni)
  // The reset request, once raised, stays until the core domain is seen in reset, and it falls
  // only then; RESET_CAUSE counts exactly those falls (up to saturation or a clear).
  `IDSCP_ASSERT(a_reset_req_held, (reset_req_q && core_up_i) |=> reset_req_q, clk_i, rst_ni)
  `IDSCP_ASSERT(a_reset_req_drop, (reset_req_q && !reset_req_d) |-> !core_up_i, clk_i, rst_ni)
  `IDSCP_ASSERT(a_reset_req_core_rst, !core_up_i |=> !reset_req_q, clk_i, rst_ni)
  `IDSCP_ASSERT(a_cause_count,
                (cause_count_d != cause_count_q) |-> (reset_taken || cause_count_clr), clk_i,
                rst_ni)
  `IDSCP_ASSERT(a_cause_s2, s2_expire |=> cause_s2_q, clk_i, rst_ni)
  // No half request after a reset of either domain: the crossings are in reset (the access,
  // heartbeat and event cells on this side) while the core domain is seen in reset, so no access
  // executes, no heartbeat is taken and no event is sent then, and no response is kept for it.
  `IDSCP_ASSERT_IMPLY(a_no_exec_core_rst, acc_valid_i, core_up_i, clk_i, rst_ni)
  `IDSCP_ASSERT_IMPLY(a_no_hb_core_rst, hb_valid_i, core_up_i, clk_i, rst_ni)
  `IDSCP_ASSERT_IMPLY(a_no_evt_core_rst, evt_valid_o, core_up_i, clk_i, rst_ni)
  `IDSCP_ASSERT_IMPLY(a_no_rdata_core_rst, rdata_valid_o, core_up_i, clk_i, rst_ni)
  `IDSCP_ASSERT_IMPLY(a_no_verr_core_rst, verr_valid_o, core_up_i, clk_i, rst_ni)
  `IDSCP_ASSERT(a_rsp_hold_core_rst, !core_up_i |=> !rsp_hold_q, clk_i, rst_ni)
  // The response register is free when an access is presented (one access at a time).
  `IDSCP_ASSERT_IMPLY(a_rsp_hold_free, acc_valid_i, !rsp_hold_q, clk_i, rst_ni)
  // Crossing ports: valid only while ready, so a payload never waits.
  `IDSCP_ASSERT_IMPLY(a_evt_valid_ready, evt_valid_o, evt_ready_i, clk_i, rst_ni)
  `IDSCP_ASSERT_IMPLY(a_rdata_valid_ready, rdata_valid_o, rdata_ready_i, clk_i, rst_ni)
  `IDSCP_ASSERT_IMPLY(a_verr_valid_ready, verr_valid_o, verr_ready_i, clk_i, rst_ni)
  // A disagreement is handed over at once or kept in the flag.
  `IDSCP_ASSERT_IMPLY(a_verr_kept, verr_any && !verr_send, verr_pend_d, clk_i, rst_ni)
  `IDSCP_ASSERT_HANDSHAKE(a_acc_handshake, acc_valid_i, acc_ready_o, acc_i, clk_i, rst_ni)
  `IDSCP_ASSERT(a_acc_idx_valid, acc_valid_i |-> (int'(acc_i.idx) < int'(NumWdtRegs)), clk_i,
                rst_ni)
  `IDSCP_ASSERT_KNOWN(a_reset_req_known, reset_req_o, clk_i, rst_ni)

endmodule
