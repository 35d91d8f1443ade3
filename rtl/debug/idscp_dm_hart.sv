// idscp_dm_hart: debug registers of one hart: halt, resume and step control, halt-on-restart,
// status, abstract register and CSR access, and four address triggers.
// The halt request is a level (HART_CTRL bit); resume is a one-cycle pulse sent only while the
// hart is halted; an abstract access is sent as a one-cycle acc_valid pulse only while the hart
// is halted and no access is in flight, otherwise it completes at once with the access error
// bit set. acc_done from the hart ends the access: read data lands in HART_ACC_DATA.
// Halt-on-restart (compute harts): a restart pulse with the bit set raises a halt request that
// stays until the hart reports halted, so the hart halts before its first instruction retires.
// Register interface: reg_wr_i is the write strobe of this hart's block (APB access phase);
// reg_rdata_o is combinational from the registers for the addressed offset; reg_hit_o tells
// whether the offset exists. A trigger with a trace action (HasTrace) goes to the core with its
// match bits clear and to the trace unit whole (trace_trig_o).
// Clock gating (ClockGating): the registers are clocked through a clock gate open in reset
// (in_reset_q), in an APB access cycle (access_i, from the port's flops) and while halt on
// restart, a pending halt, an abstract access or a resume pulse can change them without a
// register write.
// Latency: dbg_req_o and trig_o are driven from flops, one cycle after the write.
`include "idscp_assert.svh"

module idscp_dm_hart #(
    parameter bit HasRestart  = 1'b1,  // the hart has restarts (compute harts)
    parameter bit HasTrace    = 1'b0,  // trace actions of the triggers (Cfg.trace)
    parameter bit ClockGating = 1'b0   // Cfg.clock_gating
) (
    // Clock and reset; scan-test enable of the clock gate
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  logic                                                 test_en_i,
    // APB access cycle (PREADY, from flops): the only cycles with a register write
    input  logic                                                 access_i,
    // Register access from the APB port
    input  logic                    [                       5:0] reg_addr_i,
    input  logic                                                 reg_wr_i,
    input  idscp_pkg::word_t                                     reg_wdata_i,
    input  logic                    [                       3:0] reg_strb_i,
    output idscp_pkg::word_t                                     reg_rdata_o,
    output logic                                                 reg_hit_o,
    // Restart of the hart by the run controller (one-cycle pulse)
    input  logic                                                 restart_i,
    // Debug access port of the hart and its triggers
    output idscp_pkg::dbg_req_t                                  dbg_req_o,
    input  idscp_pkg::dbg_rsp_t                                  dbg_rsp_i,
    output idscp_pkg::dbg_trigger_t [idscp_pkg::NumTriggers-1:0] trig_o,
    // Triggers as programmed, with their trace actions, for the trace unit
    output idscp_pkg::dbg_trigger_t [idscp_pkg::NumTriggers-1:0] trace_trig_o
);

  import idscp_pkg::*;
  import idscp_dm_pkg::*;

  localparam int unsigned TrigIdxW = $clog2(NumTriggers);

  // ------------------------------- address decode --------------------------------------------
  logic                sel_ctrl;
  logic                sel_status;
  logic                sel_cmd;
  logic                sel_data;
  logic                sel_trig;
  logic [TrigIdxW-1:0] trig_idx;
  logic [         5:0] trig_off;
  logic                trig_off_ok;

  // Trigger k occupies HART_TRIG + TrigStride * k .. + 8: found by comparing the offset with
  // each trigger's base (four constant compares, no division).
  always_comb begin : p_trig_decode
    sel_trig = 1'b0;
    trig_idx = '0;
    trig_off = '0;
    for (int unsigned k = 0; k < NumTriggers; k++) begin
      // Seven-bit compares: the end of the last trigger is the end of the 64-byte block.
      if (({1'b0, reg_addr_i} >= 7'(HART_TRIG + TrigStride * k)) &&
          ({1'b0, reg_addr_i} < 7'(HART_TRIG + TrigStride * (k + 1)))) begin
        sel_trig = 1'b1;
        trig_idx = TrigIdxW'(k);
        trig_off = reg_addr_i - 6'(HART_TRIG + TrigStride * k);
      end
    end
  end

  assign trig_off_ok = (trig_off == TRIG_CTRL) || (trig_off == TRIG_ADDR) ||
                       (trig_off == TRIG_MASK);
  assign sel_ctrl = reg_addr_i == HART_CTRL;
  assign sel_status = reg_addr_i == HART_STATUS;
  assign sel_cmd = reg_addr_i == HART_ACC_CMD;
  assign sel_data = reg_addr_i == HART_ACC_DATA;
  assign reg_hit_o = sel_ctrl || sel_status || sel_cmd || sel_data || (sel_trig && trig_off_ok);

  // Byte-strobe merge of a register write.
  function automatic word_t merge(word_t old_value, word_t new_value, logic [3:0] strb);
    word_t result;
    for (int unsigned b = 0; b < 4; b++) begin
      result[8*b+:8] = strb[b] ? new_value[8*b+:8] : old_value[8*b+:8];
    end
    return result;
  endfunction

  // ------------------------------- control ---------------------------------------------------
  logic  halt_req_q;
  logic  halt_req_d;
  logic  step_q;
  logic  step_d;
  logic  hor_q;  // halt on restart
  logic  hor_d;
  logic  halt_pend_q;
  logic  halt_pend_d;
  logic  resume_q;
  logic  resume_d;
  word_t ctrl_wdata;

  assign ctrl_wdata = merge({28'h0, hor_q, step_q, 1'b0, halt_req_q}, reg_wdata_i, reg_strb_i);

  always_comb begin : p_ctrl
    halt_req_d  = halt_req_q;
    step_d      = step_q;
    hor_d       = hor_q;
    halt_pend_d = halt_pend_q;
    resume_d    = 1'b0;
    if (reg_wr_i && sel_ctrl) begin
      halt_req_d = ctrl_wdata[CtrlHaltReq];
      step_d     = ctrl_wdata[CtrlStep];
      hor_d      = HasRestart && ctrl_wdata[CtrlHaltOnRestart];
      resume_d   = ctrl_wdata[CtrlResume] && dbg_rsp_i.halted;
    end
    if (dbg_rsp_i.halted) begin
      halt_pend_d = 1'b0;
    end else if (restart_i && hor_q) begin
      halt_pend_d = 1'b1;
    end
  end

  // ------------------------------- abstract access -------------------------------------------
  logic         acc_busy_q;
  logic         acc_busy_d;
  logic         acc_err_q;
  logic         acc_err_d;
  logic         acc_valid_q;
  logic         acc_valid_d;
  logic  [13:0] acc_cmd_q;
  logic  [13:0] acc_cmd_d;
  word_t        acc_data_q;
  word_t        acc_data_d;
  logic         acc_start;
  logic         acc_refused;

  assign acc_start   = reg_wr_i && sel_cmd && dbg_rsp_i.halted && !acc_busy_q;
  assign acc_refused = reg_wr_i && sel_cmd && !acc_start;

  always_comb begin : p_acc
    acc_busy_d  = acc_busy_q;
    acc_err_d   = acc_err_q;
    acc_valid_d = 1'b0;
    acc_cmd_d   = acc_cmd_q;
    acc_data_d  = acc_data_q;
    if (reg_wr_i && sel_status && reg_strb_i[0] && reg_wdata_i[StatAccErr]) begin
      acc_err_d = 1'b0;
    end
    if (reg_wr_i && sel_data && !acc_busy_q) begin
      acc_data_d = merge(acc_data_q, reg_wdata_i, reg_strb_i);
    end
    if (acc_start) begin
      acc_cmd_d   = reg_wdata_i[13:0];
      acc_busy_d  = 1'b1;
      acc_valid_d = 1'b1;
    end else if (acc_refused) begin
      acc_err_d = 1'b1;
    end
    if (acc_busy_q && dbg_rsp_i.acc_done) begin
      acc_busy_d = 1'b0;
      acc_err_d  = acc_err_q || dbg_rsp_i.acc_error;
      if (!acc_cmd_q[AccWrite] && !dbg_rsp_i.acc_error) begin
        acc_data_d = dbg_rsp_i.acc_rdata;
      end
    end
  end

  // ------------------------------- triggers --------------------------------------------------
  dbg_trigger_t [NumTriggers-1:0] trig_q;
  dbg_trigger_t [NumTriggers-1:0] trig_d;

  always_comb begin : p_trig
    trig_d = trig_q;
    if (reg_wr_i && sel_trig) begin
      unique case (trig_off)
        TRIG_CTRL: begin
          trig_d[trig_idx].exec = reg_strb_i[0] ? reg_wdata_i[TrigExec] : trig_q[trig_idx].exec;
          trig_d[trig_idx].load = reg_strb_i[0] ? reg_wdata_i[TrigLoad] : trig_q[trig_idx].load;
          trig_d[trig_idx].store = reg_strb_i[0] ? reg_wdata_i[TrigStore] : trig_q[trig_idx].store;
          trig_d[trig_idx].action_halt = reg_strb_i[0] ? reg_wdata_i[TrigActionHalt] :
                                         trig_q[trig_idx].action_halt;
          trig_d[trig_idx].trace_act = reg_strb_i[0] ?
              trig_trace_e'(reg_wdata_i[TrigTraceLo+:2]) : trig_q[trig_idx].trace_act;
        end
        TRIG_ADDR: trig_d[trig_idx].addr = merge(trig_q[trig_idx].addr, reg_wdata_i, reg_strb_i);
        TRIG_MASK: trig_d[trig_idx].mask = merge(trig_q[trig_idx].mask, reg_wdata_i, reg_strb_i);
        default:   ;
      endcase
    end
    // Without the trace unit the trace action is constant (no flops).
    if (!HasTrace) begin
      for (int unsigned k = 0; k < NumTriggers; k++) begin
        trig_d[k].trace_act = TRIG_TRACE_NONE;
      end
    end
  end

  // ------------------------------- clock gate ----------------------------------------------
  // Outside APB access cycles the registers change only through halt on restart (a restart
  // pulse), a pending halt (the hart's halted status), an abstract access in flight (acc_done)
  // and the end of a resume pulse (a_gate_complete). Halt and step requests, the access error
  // and the triggers are levels that the stopped clock holds. The gate is open while the reset
  // is asserted (in_reset_q), so that the registers see clock edges in reset: a reset low from
  // power-up has no falling edge, and the simulator then takes their asynchronous reset only at
  // an edge of their clock. in_reset_q is a local flop, set by the reset and cleared at the first
  // edge after the release, so that the reset tree is not a data input of the enable.
  logic cg_en;
  logic clk_gated;

  if (ClockGating) begin : g_cg
    logic in_reset_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        in_reset_q <= 1'b1;
      end else begin
        in_reset_q <= 1'b0;
      end
    end

    assign cg_en = in_reset_q || access_i || hor_q || halt_pend_q || acc_busy_q ||
                   acc_valid_q || resume_q;

    idscp_clock_gate u_cg (
        .clk_i    (clk_i),
        .en_i     (cg_en),
        .test_en_i(test_en_i),
        .clk_o    (clk_gated)
    );

    `IDSCP_ASSERT(a_gate_complete,
                  !cg_en |-> ({halt_req_d, step_d, hor_d, halt_pend_d, resume_d, acc_busy_d,
                               acc_err_d, acc_valid_d, acc_cmd_d, acc_data_d, trig_d} ==
                              {halt_req_q, step_q, hor_q, halt_pend_q, resume_q, acc_busy_q,
                               acc_err_q, acc_valid_q, acc_cmd_q, acc_data_q, trig_q}),
                  clk_i, rst_ni)
    `IDSCP_COVER(c_gate_wake, !cg_en ##1 cg_en, clk_i, rst_ni)
  end else begin : g_no_cg
    logic unused_cg;
    assign cg_en     = 1'b1;
    assign unused_cg = ^{access_i, test_en_i, cg_en};
    assign clk_gated = clk_i;
  end

  // ------------------------------- registers -------------------------------------------------
  always_ff @(posedge clk_gated or negedge rst_ni) begin : p_regs
    if (!rst_ni) begin
      halt_req_q  <= 1'b0;
      step_q      <= 1'b0;
      hor_q       <= 1'b0;
      halt_pend_q <= 1'b0;
      resume_q    <= 1'b0;
      acc_busy_q  <= 1'b0;
      acc_err_q   <= 1'b0;
      acc_valid_q <= 1'b0;
      acc_cmd_q   <= '0;
      acc_data_q  <= '0;
      trig_q      <= '0;
    end else begin
      halt_req_q  <= halt_req_d;
      step_q      <= step_d;
      hor_q       <= hor_d;
      halt_pend_q <= halt_pend_d;
      resume_q    <= resume_d;
      acc_busy_q  <= acc_busy_d;
      acc_err_q   <= acc_err_d;
      acc_valid_q <= acc_valid_d;
      acc_cmd_q   <= acc_cmd_d;
      acc_data_q  <= acc_data_d;
      trig_q      <= trig_d;
    end
  end

  // ------------------------------- outputs ---------------------------------------------------
  always_comb begin : p_dbg_req
    dbg_req_o            = '0;
    dbg_req_o.halt_req   = halt_req_q || halt_pend_q;
    dbg_req_o.resume_req = resume_q;
    dbg_req_o.step       = step_q;
    dbg_req_o.acc_valid  = acc_valid_q;
    dbg_req_o.acc_write  = acc_cmd_q[AccWrite];
    dbg_req_o.acc_csr    = acc_cmd_q[AccCsr];
    dbg_req_o.acc_addr   = acc_cmd_q[AccAddrLo+:12];
    dbg_req_o.acc_wdata  = acc_data_q;
  end

  // A trigger with a trace action reaches the core with no match bit set.
  always_comb begin : p_trig_out
    trig_o = trig_q;
    for (int unsigned k = 0; k < NumTriggers; k++) begin
      if ((trig_q[k].trace_act == TRIG_TRACE_START) || (trig_q[k].trace_act == TRIG_TRACE_STOP))
      begin
        trig_o[k].exec  = 1'b0;
        trig_o[k].load  = 1'b0;
        trig_o[k].store = 1'b0;
      end
    end
  end

  assign trace_trig_o = trig_q;

  always_comb begin : p_rdata
    reg_rdata_o = '0;
    if (sel_ctrl) begin
      reg_rdata_o[CtrlHaltReq]       = halt_req_q;
      reg_rdata_o[CtrlStep]          = step_q;
      reg_rdata_o[CtrlHaltOnRestart] = hor_q;
    end else if (sel_status) begin
      reg_rdata_o[StatHalted]     = dbg_rsp_i.halted;
      reg_rdata_o[StatCauseLo+:3] = dbg_rsp_i.halt_cause;
      reg_rdata_o[StatAccBusy]    = acc_busy_q;
      reg_rdata_o[StatAccErr]     = acc_err_q;
      reg_rdata_o[StatHaltPend]   = halt_pend_q && !dbg_rsp_i.halted;
    end else if (sel_cmd) begin
      reg_rdata_o[13:0] = acc_cmd_q;
    end else if (sel_data) begin
      reg_rdata_o = acc_data_q;
    end else if (sel_trig) begin
      unique case (trig_off)
        TRIG_CTRL: begin
          reg_rdata_o[TrigExec]       = trig_q[trig_idx].exec;
          reg_rdata_o[TrigLoad]       = trig_q[trig_idx].load;
          reg_rdata_o[TrigStore]      = trig_q[trig_idx].store;
          reg_rdata_o[TrigActionHalt] = trig_q[trig_idx].action_halt;
          reg_rdata_o[TrigTraceLo+:2] = trig_q[trig_idx].trace_act;
        end
        TRIG_ADDR: reg_rdata_o = trig_q[trig_idx].addr;
        TRIG_MASK: reg_rdata_o = trig_q[trig_idx].mask;
        default:   reg_rdata_o = '0;
      endcase
    end
  end

  // ------------------------------- assertions ------------------------------------------------
  `IDSCP_ASSERT(a_acc_only_halted, acc_valid_q |-> dbg_rsp_i.halted, clk_i, rst_ni)
  `IDSCP_ASSERT(a_resume_only_halted, resume_q |-> dbg_rsp_i.halted, clk_i, rst_ni)
  `IDSCP_ASSERT(a_done_only_busy, dbg_rsp_i.acc_done |-> acc_busy_q, clk_i, rst_ni)
  `IDSCP_ASSERT(a_acc_pulse, acc_valid_q |=> !acc_valid_q, clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(a_req_known, dbg_req_o, clk_i, rst_ni)

endmodule
