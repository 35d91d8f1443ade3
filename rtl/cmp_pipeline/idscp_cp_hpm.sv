// idscp_cp_hpm: performance-monitor counters of one compute hart (Cfg.zihpm).
// Function: mcycle, minstret, mhpmcounter3..10 (64 bits each), mhpmevent3..10 and their high
// halves (EVENT, MINH, OF), mcountinhibit; a CSR read port (X stage or debug access), the CSR
// write port (W or debug access) and the hart's window in the compute-core register block (read
// and write by the control core). Events arrive registered at their units (ev_i); each counter's
// selected event count is registered with the inhibit bits of that cycle and added at the next
// edge. A carry out of bit 63 sets the counter's OF bit; lcofi_o is the OR of the OF bits.
// Write rule: a write of a counter half drops that counter's increment of the cycle and carries
// nothing into the other half. A CSR write and a window write of the same register in one
// cycle: the CSR write wins. clear_i (restart) returns every register to 0.
// Latency: reads combinational from the flops; writes at the edge; an event at ev_i in cycle t
// is in its counter after the edge that ends cycle t + 1; OF and lcofi_o follow the wrap's edge.
`include "idscp_assert.svh"

module idscp_cp_hpm
  import idscp_pkg::*;
  import idscp_cmp_pkg::*;
(
    // Clock and reset
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  clear_i,
    // Events of this cycle, registered at their taps; instruction retired at W
    input  hpm_ev_t               ev_i,
    input  logic                  instret_i,
    // CSR read port
    input  logic    [       11:0] csr_raddr_i,
    output word_t                 csr_rdata_o,
    output logic                  csr_hit_o,
    // CSR write port (legal writes only)
    input  logic                  csr_we_i,
    input  logic    [       11:0] csr_waddr_i,
    input  word_t                 csr_wdata_i,
    // Window of the compute-core register block: word index, write with byte strobes
    input  logic                  win_we_i,
    input  logic    [HpmIdxW-1:0] win_idx_i,
    input  word_t                 win_wdata_i,
    input  logic    [        3:0] win_strb_i,
    output word_t                 win_rdata_o,
    output logic                  win_error_o,
    // Counter-overflow interrupt level (mip.LCOFIP)
    output logic                  lcofi_o
);

  localparam int unsigned NumIdx = int'(HpmIdxLast) + 1;
  localparam int unsigned CntW = 64;
  localparam int unsigned HalfW = 32;
  localparam int unsigned IdxCnt = int'(HpmIdxCounter);
  localparam int unsigned IdxEvt = int'(HpmIdxEvent);

  // ------------------------------------------------------------------ registers
  logic [CntW-1:0] mcycle_q;
  logic [CntW-1:0] mcycle_d;
  logic [CntW-1:0] minstret_q;
  logic [CntW-1:0] minstret_d;
  logic [CntW-1:0] mcycle_val;
  logic [CntW-1:0] minstret_val;
  logic cy_pend_q;
  logic cy_pend_d;
  logic ir_pend_q;
  logic ir_pend_d;
  logic cy_inh_q;
  logic cy_inh_d;
  logic ir_inh_q;
  logic ir_inh_d;
  logic [HpmCounters-1:0] hpm_inh_q;
  logic [HpmCounters-1:0] hpm_inh_d;
  logic [HpmCounters-1:0][CntW-1:0] cnt_q;
  logic [HpmCounters-1:0][CntW-1:0] cnt_d;
  logic [HpmCounters-1:0] cnt_en;
  logic [HpmCounters-1:0][HpmEventW-1:0] evsel_q;
  logic [HpmCounters-1:0][HpmEventW-1:0] evsel_d;
  logic [HpmCounters-1:0] minh_q;
  logic [HpmCounters-1:0] minh_d;
  logic [HpmCounters-1:0] of_q;
  logic [HpmCounters-1:0] of_d;
  logic [HpmCounters-1:0][HpmIncW-1:0] inc_q;
  logic [HpmCounters-1:0][HpmIncW-1:0] inc_d;
  logic [HpmCounters-1:0] wrap;

  // ------------------------------------------------------------------ register view by index
  word_t [NumIdx-1:0] view;

  always_comb begin
    view = '0;
    view[HpmIdxMcycle] = mcycle_val[HalfW-1:0];
    view[HpmIdxMcycleH] = mcycle_val[CntW-1:HalfW];
    view[HpmIdxMinstret] = minstret_val[HalfW-1:0];
    view[HpmIdxMinstretH] = minstret_val[CntW-1:HalfW];
    view[HpmIdxInhibit][HpmInhCy] = cy_inh_q;
    view[HpmIdxInhibit][HpmInhIr] = ir_inh_q;
    view[HpmIdxInhibit][HpmFirst+:HpmCounters] = hpm_inh_q;
    view[HpmIdxOverflow][HpmFirst+:HpmCounters] = of_q;
    view[HpmIdxOverflow][HpmOvfLcof] = |of_q;
    for (int unsigned k = 0; k < HpmCounters; k++) begin
      view[IdxCnt+2*k] = cnt_q[k][HalfW-1:0];
      view[IdxCnt+2*k+1] = cnt_q[k][CntW-1:HalfW];
      view[IdxEvt+2*k][HpmEventW-1:0] = evsel_q[k];
      view[IdxEvt+2*k+1][HpmEvhOf] = of_q[k];
      view[IdxEvt+2*k+1][HpmEvhMinh] = minh_q[k];
    end
  end

  // ------------------------------------------------------------------ CSR read
  hpm_csr_t csr_r;

  assign csr_r = hpm_csr_decode(csr_raddr_i);
  assign csr_hit_o = csr_r.known;
  assign csr_rdata_o = csr_r.zero ? '0 : view[csr_r.idx];
  // The views are read only by address; the decoder marks their writes illegal.
  logic unused_csr_view;
  assign unused_csr_view = csr_r.view;

  // ------------------------------------------------------------------ window read
  logic win_valid;

  assign win_valid = (win_idx_i <= HpmIdxOverflow) ||
                     ((win_idx_i >= HpmIdxCounter) && (win_idx_i <= HpmIdxLast));
  assign win_error_o = !win_valid;
  assign win_rdata_o = win_valid ? view[win_idx_i] : '0;

  // ------------------------------------------------------------------ write ports
  // Port A: the CSR write; port B: the window write, merged byte by byte with the current value
  // and dropped when port A writes the same register. OVERFLOW is read only.
  hpm_csr_t csr_w;
  logic a_en;
  logic [HpmIdxW-1:0] a_idx;
  logic b_en;
  word_t b_val;
  word_t b_mask;

  assign csr_w = hpm_csr_decode(csr_waddr_i);
  assign a_en  = csr_we_i && csr_w.known && !csr_w.zero && !csr_w.view;
  assign a_idx = csr_w.idx;

  always_comb begin
    for (int unsigned b = 0; b < 4; b++) begin
      b_mask[8*b+:8] = {8{win_strb_i[b]}};
    end
  end

  assign b_val = (win_rdata_o & ~b_mask) | (win_wdata_i & b_mask);
  assign b_en = win_we_i && win_valid && (win_idx_i != HpmIdxOverflow) &&
                !(a_en && (a_idx == win_idx_i));

  logic  [NumIdx-1:0] wr;
  word_t [NumIdx-1:0] wr_val;

  always_comb begin
    for (int unsigned r = 0; r < NumIdx; r++) begin
      wr[r] = (a_en && (a_idx == HpmIdxW'(r))) || (b_en && (win_idx_i == HpmIdxW'(r)));
      wr_val[r] = (a_en && (a_idx == HpmIdxW'(r))) ? csr_wdata_i : b_val;
    end
  end

  // ------------------------------------------------------------------ event selection
  // The count of each counter's event in this cycle, zero while the counter is inhibited (a
  // compute hart is always in M mode, so MINH inhibits as mcountinhibit does).
  always_comb begin
    for (int unsigned k = 0; k < HpmCounters; k++) begin
      inc_d[k] = (hpm_inh_q[k] || minh_q[k]) ? '0 : hpm_ev_count(ev_i, evsel_q[k]);
    end
  end

  // ------------------------------------------------------------------ next state: counters
  // The increment is a 64-bit add of a 3-bit value (a carry-increment of the upper bits); a
  // write replaces the named half and drops the increment.
  always_comb begin
    for (int unsigned k = 0; k < HpmCounters; k++) begin
      logic [CntW:0] sum;
      logic wr_lo;
      logic wr_hi;
      wr_lo = wr[IdxCnt+2*k];
      wr_hi = wr[IdxCnt+2*k+1];
      sum = {1'b0, cnt_q[k]} + (CntW + 1)'(inc_q[k]);
      cnt_d[k] = sum[CntW-1:0];
      // The CSR port and the window may write the two halves in one cycle: both take effect.
      if (wr_lo || wr_hi) begin
        cnt_d[k][HalfW-1:0] = wr_lo ? wr_val[IdxCnt+2*k] : cnt_q[k][HalfW-1:0];
        cnt_d[k][CntW-1:HalfW] = wr_hi ? wr_val[IdxCnt+2*k+1] : cnt_q[k][CntW-1:HalfW];
      end
      wrap[k]   = sum[CntW] && !wr_lo && !wr_hi;
      cnt_en[k] = wr_lo || wr_hi || (inc_q[k] != '0) || clear_i;
    end
  end

  // mcycle and minstret follow mcountinhibit from the cycle of its write: the instruction that
  // writes IR is counted as the value it writes says, as an instruction-set simulator counts it.
  // The retirement at W (instret_i, after the load-store unit's response) and the inhibit value
  // being written arrive late in the cycle, so the count of a cycle is held in a pending bit and
  // added at the next edge: a counter's value (reads, the half a write keeps) is its register
  // plus its pending bit, an increment of flops selected by a flop.
  assign mcycle_val   = cy_pend_q ? mcycle_q + CntW'(1) : mcycle_q;
  assign minstret_val = ir_pend_q ? minstret_q + CntW'(1) : minstret_q;
  assign cy_pend_d    = !cy_inh_d && !wr[HpmIdxMcycle] && !wr[HpmIdxMcycleH];
  assign ir_pend_d    = instret_i && !ir_inh_d && !wr[HpmIdxMinstret] && !wr[HpmIdxMinstretH];

  always_comb begin
    mcycle_d   = mcycle_val;
    minstret_d = minstret_val;
    if (wr[HpmIdxMcycle]) mcycle_d[HalfW-1:0] = wr_val[HpmIdxMcycle];
    if (wr[HpmIdxMcycleH]) mcycle_d[CntW-1:HalfW] = wr_val[HpmIdxMcycleH];
    if (wr[HpmIdxMinstret]) minstret_d[HalfW-1:0] = wr_val[HpmIdxMinstret];
    if (wr[HpmIdxMinstretH]) minstret_d[CntW-1:HalfW] = wr_val[HpmIdxMinstretH];
  end

  // ------------------------------------------------------------------ next state: setup
  // A wrap in the cycle of a write of OF sets OF.
  always_comb begin
    cy_inh_d  = cy_inh_q;
    ir_inh_d  = ir_inh_q;
    hpm_inh_d = hpm_inh_q;
    if (wr[HpmIdxInhibit]) begin
      cy_inh_d  = wr_val[HpmIdxInhibit][HpmInhCy];
      ir_inh_d  = wr_val[HpmIdxInhibit][HpmInhIr];
      hpm_inh_d = wr_val[HpmIdxInhibit][HpmFirst+:HpmCounters];
    end
    for (int unsigned k = 0; k < HpmCounters; k++) begin
      evsel_d[k] = evsel_q[k];
      minh_d[k] = minh_q[k];
      of_d[k] = of_q[k];
      if (wr[IdxEvt+2*k]) begin
        evsel_d[k] = wr_val[IdxEvt+2*k][HpmEventW-1:0];
      end
      if (wr[IdxEvt+2*k+1]) begin
        minh_d[k] = wr_val[IdxEvt+2*k+1][HpmEvhMinh];
        of_d[k]   = wr_val[IdxEvt+2*k+1][HpmEvhOf];
      end
      if (wrap[k]) begin
        of_d[k] = 1'b1;
      end
    end
  end

  // ------------------------------------------------------------------ registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mcycle_q   <= '0;
      minstret_q <= '0;
      cy_pend_q  <= 1'b0;
      ir_pend_q  <= 1'b0;
    end else if (clear_i) begin
      mcycle_q   <= '0;
      minstret_q <= '0;
      cy_pend_q  <= 1'b0;
      ir_pend_q  <= 1'b0;
    end else begin
      mcycle_q   <= mcycle_d;
      minstret_q <= minstret_d;
      cy_pend_q  <= cy_pend_d;
      ir_pend_q  <= ir_pend_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cy_inh_q <= 1'b0;
      ir_inh_q <= 1'b0;
      hpm_inh_q <= '0;
      evsel_q <= '0;
      minh_q <= '0;
      of_q <= '0;
      inc_q <= '0;
    end else if (clear_i) begin
      cy_inh_q <= 1'b0;
      ir_inh_q <= 1'b0;
      hpm_inh_q <= '0;
      evsel_q <= '0;
      minh_q <= '0;
      of_q <= '0;
      inc_q <= '0;
    end else begin
      cy_inh_q <= cy_inh_d;
      ir_inh_q <= ir_inh_d;
      hpm_inh_q <= hpm_inh_d;
      evsel_q <= evsel_d;
      minh_q <= minh_d;
      of_q <= of_d;
      inc_q <= inc_d;
    end
  end

  for (genvar k = 0; k < HpmCounters; k++) begin : g_cnt
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cnt_q[k] <= '0;
      end else if (cnt_en[k]) begin
        cnt_q[k] <= clear_i ? '0 : cnt_d[k];
      end
    end
  end

  assign lcofi_o = |of_q;

  // ------------------------------------------------------------------ assertions
  `IDSCP_STATIC_ASSERT(
      g_idx_check, (IdxCnt + 2 * HpmCounters == IdxEvt) && (IdxEvt + 2 * HpmCounters == NumIdx),
      "idscp_cp_hpm: register index layout")
  // At most six events of one kind in one cycle (the corrected-error ports of a compute hart).
  for (genvar k = 0; k < HpmCounters; k++) begin : g_assert
    `IDSCP_ASSERT(a_inc_bound, inc_q[k] <= HpmIncW'(6), clk_i, rst_ni)
    // OF is cleared only by a write or a restart.
    `IDSCP_ASSERT(a_of_sticky, $fell(of_q[k]) |-> $past(wr[IdxEvt+2*k+1] || clear_i), clk_i, rst_ni)
    // A counter changes only by its increment, a write or a restart.
    `IDSCP_ASSERT(a_cnt_step,
                  ($past(
                      !clear_i && !wr[IdxCnt+2*k] && !wr[IdxCnt+2*k+1]
                  )) |-> (cnt_q[k] == $past(
                      cnt_q[k] + CntW'(inc_q[k])
                  )),
                  clk_i, rst_ni)
  end
  // A pending count comes from the cycle before: a retirement not inhibited, or a cycle.
  `IDSCP_ASSERT(a_ir_pend_on_retire, ir_pend_q |-> $past(instret_i && !ir_inh_d), clk_i, rst_ni)
  // A window write is lost only to the hart's own CSR write of the same register.
  logic win_wr_req;
  logic win_wr_lost;
  assign win_wr_req  = win_we_i && win_valid && (win_idx_i != HpmIdxOverflow);
  assign win_wr_lost = a_en && (a_idx == win_idx_i);
  `IDSCP_ASSERT(a_window_write_kept, win_wr_req |-> (b_en || win_wr_lost), clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(a_win_ctrl_known, {win_we_i, win_we_i ? win_idx_i : '0}, clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(a_lcofi_known, lcofi_o, clk_i, rst_ni)

endmodule
