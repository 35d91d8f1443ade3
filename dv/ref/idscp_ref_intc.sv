// idscp_ref_intc: cycle-accurate model of the interrupt controller and timer (INTC and TIMER
// register blocks), written from the interrupt-controller chapter and the interrupt-controller
// and timer tables of the register chapter.
// State: per source the two synchronizer stages, the two later samples of the input filter, the
// previous filtered value, pending, in service and owner; priorities, edge bits, per-target
// enables and thresholds, the bus-error latch, the two-stage search result of every target, the
// claim in flight, the 64-bit timer, the compare registers, the two-stage compare pipeline and
// the software-interrupt bits.
// Use: reset() while the reset is asserted; then once per clock edge step() with the inputs of
// the cycle that edge ends (requests accepted in that cycle, bus-error pulses and the irq_i value
// sampled at that edge). Between two steps the exp_* functions give the outputs of the cycle.
// Input filter: the gateway sees the majority of the last three synchronized samples (sync2 and
// the two samples before it).
// Readings where the chapter leaves a choice (listed in the test's header): the previous-value
// flop follows the filtered input in every cycle; the gateway rule of a cycle is the EDGE value of
// that cycle; a T_CLAIM read answered with error is not a claim (one-cycle error response, ready
// stays high); the unwritten bytes of a written MTIME half keep their value (the written half
// does not count in the write cycle; only the other half counts on).
// A read of T_CLAIM by the debug system bus (master DBG) is a debug claim read: it runs like a
// claim (ready low for two cycles, answer in c + 3, the same search result and check) and returns
// the same value, but commits nothing (pending, in service and owner unchanged).
class idscp_ref_intc;

  typedef logic [31:0] word_t;
  typedef logic [63:0] src_vec_t;

  // Register kinds of the decode.
  typedef enum int {
    R_PRIO,
    R_PENDING,
    R_EDGE,
    R_BUSERR,
    R_TEN_LO,
    R_TEN_HI,
    R_TTHR,
    R_TCLAIM,
    R_MTIME_LO,
    R_MTIME_HI,
    R_MTIMECMP_LO,
    R_MTIMECMP_HI,
    R_MSIP,
    R_NONE  // error response
  } kind_e;

  localparam int unsigned MaxTargets = 8;
  localparam int unsigned ClaimValidBit = 31;
  localparam logic [2:0] PrioMask = 3'h7;

  int unsigned num_src;
  int unsigned num_cmp;

  // Gateway and source state.
  src_vec_t sync1;
  src_vec_t sync2;
  src_vec_t samp1;  // sync2 one cycle back
  src_vec_t samp2;  // sync2 two cycles back
  src_vec_t prev;  // filtered input one cycle back
  src_vec_t pending;
  src_vec_t insvc;
  logic [2:0] owner[64];
  logic [2:0] prio[64];
  src_vec_t edge_mode;
  src_vec_t enable[MaxTargets];
  logic [2:0] thr[MaxTargets];
  logic [7:0] buserr;
  // Search pipeline: result of the state one and two cycles back; [t] valid and source.
  bit srch1_v[MaxTargets];
  int srch1_s[MaxTargets];
  bit srch2_v[MaxTargets];
  int srch2_s[MaxTargets];
  // Claim in flight.
  bit claim_act;
  bit claim_dbg;  // the claim in flight is a debug claim read (commits nothing)
  int claim_age;
  int claim_t;
  bit claim_v;
  int claim_s;
  // Timer.
  logic [63:0] mtime;
  logic [63:0] mtimecmp[MaxTargets];
  logic [7:0] msip;
  logic [7:0] mtip_s1;
  logic [7:0] mtip_q;
  // Responses of the next cycle.
  bit rsp_v;
  word_t rsp_rdata;
  bit rsp_err;
  bit tmr_rsp_v;
  word_t tmr_rsp_rdata;
  bit tmr_rsp_err;
  // Event counts for the test's coverage.
  int unsigned n_claims;
  int unsigned n_claims_valid;
  int unsigned n_debug_claims;  // debug claim reads that returned a source
  int unsigned n_claims_lost;  // search result stopped being a candidate before the commit
  int unsigned n_completes;
  int unsigned n_completes_ignored;
  int unsigned n_edge_in_service;
  int unsigned n_edge_at_commit;
  int unsigned n_buserr_set_clr;

  function new(int unsigned num_src, int unsigned num_cmp);
    this.num_src = num_src;
    this.num_cmp = num_cmp;
    reset();
  endfunction

  function automatic src_vec_t src_mask();
    return (num_src >= 64) ? '1 : ((64'h1 << num_src) - 64'h1);
  endfunction

  function automatic logic [7:0] hart_mask();
    return 8'((1 << (num_cmp + 1)) - 1);
  endfunction

  function automatic word_t apply_strb(word_t old_v, word_t new_v, logic [3:0] strb);
    word_t res;
    for (int b = 0; b < 4; b++) res[8*b+:8] = strb[b] ? new_v[8*b+:8] : old_v[8*b+:8];
    return res;
  endfunction

  function void reset();
    sync1 = '0;
    sync2 = '0;
    samp1 = '0;
    samp2 = '0;
    prev = '0;
    pending = '0;
    insvc = '0;
    edge_mode = '0;
    buserr = '0;
    for (int s = 0; s < 64; s++) begin
      owner[s] = '0;
      prio[s]  = '0;
    end
    for (int t = 0; t < MaxTargets; t++) begin
      enable[t] = '0;
      thr[t] = '0;
      srch1_v[t] = 1'b0;
      srch1_s[t] = 0;
      srch2_v[t] = 1'b0;
      srch2_s[t] = 0;
      mtimecmp[t] = '1;
    end
    claim_act = 1'b0;
    claim_dbg = 1'b0;
    claim_age = 0;
    mtime = '0;
    msip = '0;
    mtip_s1 = '0;
    mtip_q = '0;
    rsp_v = 1'b0;
    tmr_rsp_v = 1'b0;
    rsp_rdata = '0;
    rsp_err = 1'b0;
    tmr_rsp_rdata = '0;
    tmr_rsp_err = 1'b0;
  endfunction

  // ------------------------------- delivery ---------------------------------------------------
  function automatic bit is_candidate(int s, int t);
    return pending[s] && !insvc[s] && enable[t][s] && (prio[s] > thr[t]);
  endfunction

  // Claimable source of target t in the current state: highest priority, lowest index on ties.
  function automatic bit best(int t, output int src);
    logic [2:0] bp;
    bit v;
    v   = 1'b0;
    bp  = '0;
    src = 0;
    for (int s = 0; s < int'(num_src); s++) begin
      if (is_candidate(s, t) && (!v || (prio[s] > bp))) begin
        v   = 1'b1;
        bp  = prio[s];
        src = s;
      end
    end
    return v;
  endfunction

  // ------------------------------- decode -----------------------------------------------------
  function automatic kind_e intc_kind(logic [11:0] off, output int idx);
    logic [11:0] w;
    int t;
    w   = {off[11:2], 2'b00};
    idx = 0;
    if (w < 12'h100) begin
      idx = int'(w[11:2]);
      return R_PRIO;
    end
    if ((w == 12'h100) || (w == 12'h104)) begin
      idx = int'(w[2]);
      return R_PENDING;
    end
    if ((w == 12'h180) || (w == 12'h184)) begin
      idx = int'(w[2]);
      return R_EDGE;
    end
    if (w == 12'h1C0) return R_BUSERR;
    if ((w >= 12'h200) && (w < 12'h300)) begin
      t   = int'(w[7:5]);
      idx = t;
      if (t > int'(num_cmp)) return R_NONE;
      case (w[4:2])
        3'd0: return R_TEN_LO;
        3'd1: return R_TEN_HI;
        3'd2: return R_TTHR;
        3'd3: return R_TCLAIM;
        default: return R_NONE;
      endcase
    end
    return R_NONE;
  endfunction

  function automatic kind_e tmr_kind(logic [11:0] off, output int idx);
    logic [11:0] w;
    w   = {off[11:2], 2'b00};
    idx = 0;
    if (w == 12'h000) return R_MTIME_LO;
    if (w == 12'h004) return R_MTIME_HI;
    if ((w >= 12'h100) && (w < 12'h140)) begin
      idx = int'(w[5:3]);
      if (idx > int'(num_cmp)) return R_NONE;
      return w[2] ? R_MTIMECMP_HI : R_MTIMECMP_LO;
    end
    if ((w >= 12'h200) && (w < 12'h220)) begin
      idx = int'(w[4:2]);
      if (idx > int'(num_cmp)) return R_NONE;
      return R_MSIP;
    end
    return R_NONE;
  endfunction

  // Access rule of the INTC block: 1 = answered with error.
  function automatic bit intc_denied(idscp_pkg::rb_req_t r, kind_e k, int idx);
    if (k == R_NONE) return 1'b1;
    if ((r.master == idscp_pkg::RB_MST_CMP) &&
        ((k == R_TEN_LO) || (k == R_TEN_HI) || (k == R_TTHR) || (k == R_TCLAIM))) begin
      return idx != int'(r.hart);
    end
    return 1'b0;
  endfunction

  function automatic bit tmr_denied(idscp_pkg::rb_req_t r, kind_e k, int idx);
    if (k == R_NONE) return 1'b1;
    if ((r.master == idscp_pkg::RB_MST_CMP) && r.write &&
        ((k == R_MTIMECMP_LO) || (k == R_MTIMECMP_HI) || (k == R_MSIP))) begin
      return idx != int'(r.hart);
    end
    return 1'b0;
  endfunction

  // 1 when the request would be a claim (T_CLAIM read that is not denied).
  function automatic bit is_claim(idscp_pkg::rb_req_t r);
    kind_e k;
    int idx;
    k = intc_kind(r.addr[11:0], idx);
    return !r.write && (k == R_TCLAIM) && !intc_denied(r, k, idx);
  endfunction

  function automatic word_t intc_read(kind_e k, int idx);
    word_t v;
    v = '0;
    case (k)
      R_PRIO: if (idx < int'(num_src)) v[2:0] = prio[idx];
      R_PENDING: v = (pending & src_mask()) >> (32 * idx);
      R_EDGE: v = (edge_mode & src_mask()) >> (32 * idx);
      R_BUSERR: v[7:0] = buserr;
      R_TEN_LO: v = enable[idx][31:0];
      R_TEN_HI: v = enable[idx][63:32];
      R_TTHR: v[2:0] = thr[idx];
      default: v = '0;
    endcase
    return v;
  endfunction

  function automatic word_t tmr_read(kind_e k, int idx);
    case (k)
      R_MTIME_LO: return mtime[31:0];
      R_MTIME_HI: return mtime[63:32];
      R_MTIMECMP_LO: return mtimecmp[idx][31:0];
      R_MTIMECMP_HI: return mtimecmp[idx][63:32];
      R_MSIP: return {31'h0, msip[idx]};
      default: return '0;
    endcase
  endfunction

  // ------------------------------- outputs of the current cycle -------------------------------
  function automatic bit exp_ready();
    return !claim_act;
  endfunction

  function automatic logic [7:0] exp_meip();
    logic [7:0] m;
    m = '0;
    for (int t = 0; t <= int'(num_cmp); t++) m[t] = srch2_v[t];
    return m;
  endfunction

  function automatic logic [7:0] exp_mtip();
    return mtip_q;
  endfunction

  function automatic logic [7:0] exp_msip();
    return msip;
  endfunction

  function automatic logic [7:0] exp_buserr_irq();
    return buserr;
  endfunction

  // ------------------------------- synchronizer upset -----------------------------------------
  // An upset of one synchronizer stage of source s in the current cycle: stage 0 is the first
  // flop (its wrong value reaches sync2 at the next edge), stage 1 the second (sync2 now, seen by
  // the input filter at the next edge). Both flops reload at the next edge.
  function void upset_sync(int stage, int s);
    if (stage == 0) sync1[s] = !sync1[s];
    else sync2[s] = !sync2[s];
  endfunction

  // ------------------------------- one clock edge ---------------------------------------------
  // Advances the state from cycle c to cycle c + 1. rb_acc / tmr_acc: a request of the block was
  // accepted in cycle c (valid and ready); irq: the input value sampled at the edge.
  function void step(bit rb_acc, idscp_pkg::rb_req_t rb_req, bit tmr_acc,
                     idscp_pkg::rb_req_t tmr_req, logic [7:0] bus_err, src_vec_t irq);
    bit b_v[MaxTargets];
    int b_s[MaxTargets];
    src_vec_t commit_m;
    src_vec_t complete_m;
    src_vec_t insvc_n;
    src_vec_t rise;
    src_vec_t pend_n;
    src_vec_t edge_c;
    src_vec_t filt;
    logic [7:0] buserr_clr;
    logic [7:0] cmp_now;
    logic [63:0] mtime_n;
    kind_e k;
    int idx;
    bit den;
    commit_m = '0;
    complete_m = '0;
    buserr_clr = '0;
    edge_c = edge_mode;  // gateway rule of this cycle (a write of EDGE applies from the next)
    filt = (sync2 & samp1) | (sync2 & samp2) | (samp1 & samp2);  // input filter of this cycle
    // Search of the state of this cycle.
    for (int t = 0; t <= int'(num_cmp); t++) b_v[t] = best(t, b_s[t]);
    // Timer compare of the state of this cycle (stage 1).
    cmp_now = '0;
    for (int h = 0; h <= int'(num_cmp); h++) cmp_now[h] = (mtime >= mtimecmp[h]);
    // Responses of the next cycle.
    rsp_v = 1'b0;
    rsp_rdata = '0;
    rsp_err = 1'b0;
    tmr_rsp_v = 1'b0;
    tmr_rsp_rdata = '0;
    tmr_rsp_err = 1'b0;
    // Claim commit (cycle c + 2 of the claim): checks the current state of the one source.
    if (claim_act) begin
      if (claim_age == 1) begin
        rsp_v = 1'b1;
        if (claim_v && is_candidate(claim_s, claim_t) && claim_dbg) begin
          rsp_rdata = 32'(1 << ClaimValidBit) | 32'(claim_s);
          n_debug_claims++;
        end else if (claim_v && is_candidate(claim_s, claim_t)) begin
          commit_m[claim_s] = 1'b1;
          owner[claim_s] = 3'(claim_t);
          rsp_rdata = 32'(1 << ClaimValidBit) | 32'(claim_s);
          n_claims_valid++;
          if (edge_mode[claim_s] && filt[claim_s] && !prev[claim_s]) n_edge_at_commit++;
        end else if (claim_v) begin
          n_claims_lost++;
        end
        claim_act = 1'b0;
      end else begin
        claim_age++;
      end
    end
    // INTC request of this cycle.
    if (rb_acc) begin
      k   = intc_kind(rb_req.addr[11:0], idx);
      den = intc_denied(rb_req, k, idx);
      if (!rb_req.write && (k == R_TCLAIM) && !den) begin
        claim_act = 1'b1;
        claim_dbg = rb_req.master == idscp_pkg::RB_MST_DBG;
        claim_age = 0;
        claim_t   = idx;
        claim_v   = b_v[idx];
        claim_s   = b_s[idx];
        n_claims++;
      end else begin
        rsp_v   = 1'b1;
        rsp_err = den;
        if (!den && !rb_req.write) rsp_rdata = intc_read(k, idx);
        if (!den && rb_req.write) intc_write(rb_req, k, idx, complete_m, buserr_clr);
      end
    end
    // Source state of the next cycle.
    insvc_n = (insvc | commit_m) & ~complete_m;
    rise = filt & ~prev;
    for (int s = 0; s < int'(num_src); s++) begin
      if (edge_c[s] && rise[s] && insvc[s]) n_edge_in_service++;
    end
    pend_n = (edge_c & (rise | (pending & ~commit_m))) | (~edge_c & filt & ~insvc_n);
    pending = pend_n & src_mask();
    insvc = insvc_n & src_mask();
    prev = filt;
    samp2 = samp1;
    samp1 = sync2;
    sync2 = sync1;
    sync1 = irq & src_mask();
    // Bus-error latch: a pulse wins over a clear of the same cycle.
    if ((buserr_clr & bus_err) != 0) n_buserr_set_clr++;
    buserr = ((buserr & ~buserr_clr) | bus_err) & hart_mask();
    // Search pipeline.
    for (int t = 0; t < MaxTargets; t++) begin
      srch2_v[t] = srch1_v[t];
      srch2_s[t] = srch1_s[t];
      srch1_v[t] = (t <= int'(num_cmp)) ? b_v[t] : 1'b0;
      srch1_s[t] = (t <= int'(num_cmp)) ? b_s[t] : 0;
    end
    // Timer.
    mtime_n[31:0]  = mtime[31:0] + 32'h1;
    mtime_n[63:32] = mtime[63:32] + ((mtime[31:0] == '1) ? 32'h1 : 32'h0);
    if (tmr_acc) begin
      k = tmr_kind(tmr_req.addr[11:0], idx);
      den = tmr_denied(tmr_req, k, idx);
      tmr_rsp_v = 1'b1;
      tmr_rsp_err = den;
      if (!den && !tmr_req.write) tmr_rsp_rdata = tmr_read(k, idx);
      if (!den && tmr_req.write) tmr_write(tmr_req, k, idx, mtime_n);
    end
    mtime   = mtime_n;
    mtip_q  = mtip_s1;
    mtip_s1 = cmp_now;
  endfunction

  function void intc_write(idscp_pkg::rb_req_t r, kind_e k, int idx, inout src_vec_t complete_m,
                           inout logic [7:0] buserr_clr);
    bit cmp;
    word_t v;
    int s;
    cmp = (r.master == idscp_pkg::RB_MST_CMP);
    case (k)
      R_PRIO:  if (!cmp && r.strb[0] && (idx < int'(num_src))) prio[idx] = r.wdata[2:0] & PrioMask;
      R_EDGE: begin
        if (!cmp) begin
          v = (idx == 0) ? edge_mode[31:0] : edge_mode[63:32];
          v = apply_strb(v, r.wdata, r.strb);
          if (idx == 0) edge_mode[31:0] = v;
          else edge_mode[63:32] = v;
          edge_mode &= src_mask();
        end
      end
      R_BUSERR: begin
        if (r.strb[0]) begin
          if (cmp) buserr_clr = r.wdata[7:0] & 8'(1 << r.hart);
          else buserr_clr = r.wdata[7:0];
          buserr_clr &= hart_mask();
        end
      end
      R_TEN_LO: begin
        enable[idx][31:0] = apply_strb(enable[idx][31:0], r.wdata, r.strb);
        enable[idx] &= src_mask();
      end
      R_TEN_HI: begin
        enable[idx][63:32] = apply_strb(enable[idx][63:32], r.wdata, r.strb);
        enable[idx] &= src_mask();
      end
      R_TTHR:  if (r.strb[0]) thr[idx] = r.wdata[2:0];
      R_TCLAIM: begin
        s = int'(r.wdata[5:0]);
        n_completes++;
        if ((s < int'(num_src)) && insvc[s] && (owner[s] == 3'(idx))) complete_m[s] = 1'b1;
        else n_completes_ignored++;
      end
      default: ;
    endcase
  endfunction

  function void tmr_write(idscp_pkg::rb_req_t r, kind_e k, int idx, inout logic [63:0] mtime_n);
    bit cmp;
    cmp = (r.master == idscp_pkg::RB_MST_CMP);
    case (k)
      R_MTIME_LO: if (!cmp) mtime_n[31:0] = apply_strb(mtime[31:0], r.wdata, r.strb);
      R_MTIME_HI: if (!cmp) mtime_n[63:32] = apply_strb(mtime[63:32], r.wdata, r.strb);
      R_MTIMECMP_LO: mtimecmp[idx][31:0] = apply_strb(mtimecmp[idx][31:0], r.wdata, r.strb);
      R_MTIMECMP_HI: mtimecmp[idx][63:32] = apply_strb(mtimecmp[idx][63:32], r.wdata, r.strb);
      R_MSIP: if (r.strb[0]) msip[idx] = r.wdata[0];
      default: ;
    endcase
  endfunction

endclass
