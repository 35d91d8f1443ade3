// tb_intc: unit test of the interrupt controller and timer idscp_intc_top, written from the
// interrupt-controller chapter and the interrupt-controller and timer tables of the register
// chapter.
// One engine runs at every falling clock edge: it advances the cycle-accurate reference model
// (dv/ref/idscp_ref_intc.sv) by the previous rising edge, compares every output with it
// (meip_o, mtip_o, msip_o, bus_err_irq_o, mtime_o, both ready signals, both responses with
// valid, error and rdata), then drives the register requests of the cycle (held while
// rb_req_ready_o is low), the bus-error pulses and reset. irq_i is driven by an asynchronous
// process that changes sources at random times inside the clock period (never within 20 ps of
// a rising edge); the model takes the value sampled at each rising edge.
// Directed phases: reset values; every hole of both blocks; access rules of every master
// (a compute hart reaches only its own target block, and writes only its own MTIMECMP and MSIP;
// PRIO, EDGE and MTIME writes of compute harts are ignored); strobes and slots of sources and
// harts that do not exist; measured latencies (input edge to meip, write to meip, claim to the
// next claim, claim to meip); level and edge gateways, in-service edges, edges in the commit
// cycle; claim races between targets in consecutive cycles; claims that lose their source
// before the commit; completes by the wrong target; bus-error latch against its clear; the
// timer carry, compare pipeline and MSIP. Then random traffic with enables, priorities and
// thresholds changed under traffic, claim/complete from every target, timer traffic and resets.
// Upsets (doc/units/intc.rst, Triplication): one bit of one copy of a triplicated register is
// forced for one cycle (force at a falling edge, release at the next rising edge), for every
// register of tb_intc_upset_paths.svh and every copy in a directed phase, then at random under
// the random traffic. The model is not told: every output must stay the model's, and
// voter_err_o must carry exactly one event (src ERR_SRC_INTC_VOTER, sev SEV_CORRECTED, other
// fields 0) in the cycle after each upset and none in any other cycle of the test. Synchronizer
// stages (idscp_sync, single): a flipped stage of a source whose input is stable changes nothing
// (model not told, no event); a flipped stage around a pulse of the chapter's minimum width
// (three samples) on an edge source still gives exactly one claimable request (the model is told
// of the wrong sample, and the claim result is checked against the source number). The
// synchronizer's own delay assertion is switched off for the edges after such a flip; Verilator
// ignores the scope of $assertoff, so every concurrent assertion is off for those four edges.
// Readings of the chapter taken here:
// * The previous-value flop of a gateway follows the synchronizer output in every cycle, also
//   for a level source. EDGE is changed only while the priority of the source is 0 (the
//   chapter's rule); the rule of a cycle is the EDGE value of that cycle.
// * A T_CLAIM read that is answered with error (a compute hart reading another target's
//   T_CLAIM) is not a claim: its response comes one cycle after the request and ready stays high.
// * A compute write of BUSERR clears the writer's bit only if that bit of wdata is 1.
// * A partial-strobe MTIME write: the unwritten bytes of the written half keep their value of
//   the write cycle (the written half does not count in that cycle; only the other half counts
//   on, as the chapter says).
// * Resets last at least two clock cycles.
// Checks are counted per category and printed; a category without any check, a coverage point
// never hit, or any mismatch fails the test.
`include "idscp_tb_cfg.svh"
`include "tb_intc_upset_paths.svh"

module tb_intc;

  import idscp_pkg::*;
  import idscp_regmap_pkg::*;
  import idscp_intc_tb_pkg::idscp_ref_intc;

  localparam idscp_cfg_pkg::cfg_t Cfg = `IDSCP_TB_CFG;
  localparam int N = Cfg.num_cmp_harts;
  localparam int S = Cfg.irq_sources;
  localparam int unsigned MaxCycles = 400_000;
  localparam int unsigned RandomCycles = 150_000;
  localparam int unsigned ResetGapMin = 6_000;
  localparam int unsigned ResetGapMax = 20_000;
  localparam int MaxReports = 4;
  localparam real HalfPeriodNs = 1.25;  // clk_core 400 MHz
  localparam int PeriodPs = 2500;
  localparam int FirstRisePs = 1250;
  localparam int EdgeGuardPs = 20;  // irq_i never changes this close to a rising edge
  localparam logic [31:0] ClaimValid = 32'h8000_0000;
  localparam int ExpIrqToMeip = 6;  // chapter: change before edge of cycle c, meip in c + 6
  localparam int ExpWriteToMeip = 3;
  localparam int ExpClaimToClaim = 3;
  localparam int ExpClaimToMeip = 5;

  logic clk;
  logic rst_n;
  logic [S-1:0] irq;
  logic rb_valid;
  logic rb_ready;
  rb_req_t rb_req;
  logic rb_rsp_valid;
  rb_rsp_t rb_rsp;
  logic tmr_valid;
  logic tmr_ready;
  rb_req_t tmr_req;
  logic tmr_rsp_valid;
  rb_rsp_t tmr_rsp;
  logic [N:0] bus_err;
  logic [N:0] meip;
  logic [N:0] mtip;
  logic [N:0] msip;
  logic [N:0] bus_err_irq;
  logic [63:0] mtime;
  err_event_t voter_err;
  localparam int LastGroup = (S + 7) / 8 - 1;  // last group of the priority search
  localparam int MinPulse = 3;  // chapter: minimum pulse width of an edge source (samples)

  idscp_intc_top #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .irq_i          (irq),
      .rb_req_valid_i (rb_valid),
      .rb_req_ready_o (rb_ready),
      .rb_req_i       (rb_req),
      .rb_rsp_valid_o (rb_rsp_valid),
      .rb_rsp_o       (rb_rsp),
      .tmr_req_valid_i(tmr_valid),
      .tmr_req_ready_o(tmr_ready),
      .tmr_req_i      (tmr_req),
      .tmr_rsp_valid_o(tmr_rsp_valid),
      .tmr_rsp_o      (tmr_rsp),
      .bus_err_i      (bus_err),
      .meip_o         (meip),
      .mtip_o         (mtip),
      .msip_o         (msip),
      .bus_err_irq_o  (bus_err_irq),
      .mtime_o        (mtime),
      .voter_err_o    (voter_err)
  );

  initial clk = 1'b0;
  always #(HalfPeriodNs) clk = ~clk;

  // ------------------------------- protocol assertions ------------------------------------
  // Payload stable while a request waits (bench side), one response per accepted request.
  property p_req_stable;
    @(posedge clk) disable iff (!rst_n) (rb_valid && !rb_ready) |=> (rb_valid && $stable(
        rb_req
    ));
  endproperty
  a_req_stable :
  assert property (p_req_stable);
  property p_ready_after_claim;
    @(posedge clk) disable iff (!rst_n) (!rb_ready ##1 !rb_ready) |=> rb_ready;
  endproperty
  a_ready_low_two :
  assert property (p_ready_after_claim);
  property p_tmr_ready;
    @(posedge clk) disable iff (!rst_n) tmr_ready;
  endproperty
  a_tmr_ready :
  assert property (p_tmr_ready);
  property p_tmr_rsp;
    @(posedge clk) disable iff (!rst_n) tmr_valid |=> tmr_rsp_valid;
  endproperty
  a_tmr_rsp :
  assert property (p_tmr_rsp);

  // ------------------------------- reporting ----------------------------------------------
  int unsigned cycle;
  int unsigned n_errors;
  int unsigned cat_n[string];
  int unsigned chk_n[string];
  int unsigned phase_n[string];
  string phase;

  always @(posedge clk) begin
    if (cycle > MaxCycles) begin
      $display("TEST FAILED: watchdog: %0d cycles", cycle);
      $fatal(1, "tb_intc: watchdog");
    end
  end

  function automatic void chk(input bit ok, input string what, input string detail);
    string key;
    if (!chk_n.exists(what)) chk_n[what] = 0;
    chk_n[what]++;
    if (!phase_n.exists(phase)) phase_n[phase] = 0;
    phase_n[phase]++;
    if (ok) return;
    key = {phase, ": ", what};
    n_errors++;
    if (!cat_n.exists(key)) cat_n[key] = 0;
    cat_n[key]++;
    if (cat_n[key] <= MaxReports) $display("MISMATCH cycle %0d [%s] %s", cycle, key, detail);
  endfunction

  // ------------------------------- model and stimulus state -------------------------------
  idscp_ref_intc m;
  event ev_cycle;
  rb_req_t q_intc[$];
  rb_req_t q_tmr[$];
  logic [N:0] q_berr[$];
  bit rst_ctl;
  bit in_reset;
  bit rand_mode;
  int unsigned rand_rate;
  int unsigned tmr_rate;
  int unsigned berr_rate;
  // Request of the current cycle and whether it is accepted.
  bit cur_v;
  rb_req_t cur_r;
  bit cur_acc;
  bit cur_tv;
  rb_req_t cur_tr;
  logic [N:0] cur_berr;
  logic [S-1:0] irq_smp;
  // Response bookkeeping for the check categories.
  string rsp_cat;
  string rsp_cat_q[$];
  string tmr_cat;
  // Asynchronous irq driver.
  bit irq_auto;
  int unsigned irq_gap_ps;  // mean gap between two changes of some source
  logic [S-1:0] irq_val;

  // Coverage and measurements.
  int unsigned cv_race;  // a claim waiting while the previous one is in flight
  int unsigned cv_race_targets;  // ... from another target
  int unsigned cv_spurious;  // claim answered with valid clear while meip was high
  int unsigned cv_reset_claim;  // reset with a claim in flight
  int unsigned cv_denied;
  int unsigned cv_mtip_rise;
  int unsigned cv_meip_rise;
  int unsigned cv_subword;
  int unsigned cv_cmp_own;
  int lat_irq_min;
  int lat_irq_max;
  int lat_wr;
  int lat_cc_min;
  int lat_cc_max;
  int lat_cm;
  int last_claim_cycle;
  // Upsets: the event expected in the next cycle, counts per register and the last upset.
  bit ups_expect;
  bit ups_random;  // random upsets of copies under traffic
  int unsigned ups_n[`TB_INTC_UPSET_NUM];
  int unsigned ups_total;
  int unsigned ups_sync_stable;
  int unsigned ups_sync_pulse;
  int unsigned n_voter_events;
  int unsigned n_voter_expected;
  string ups_last;
  logic [31:0] claim_last;  // rdata of the last claim response
  int unsigned edge_cnt;  // rising edges since the start
  int unsigned irq_edge;  // edge_cnt when irq_set changed its source

  // ------------------------------- asynchronous irq_i -------------------------------------
  initial begin
    irq_val = '0;
    irq = '0;
    irq_auto = 1'b0;
    irq_gap_ps = 800;
  end

  // Waits a random time that does not end within EdgeGuardPs of a rising edge.
  task automatic async_delay(input int unsigned max_ps);
    int unsigned d;
    longint now_ps;
    int ph;
    d = $urandom_range(max_ps, 1);
    now_ps = longint'($realtime * 1000.0);
    ph = int'((now_ps + d - FirstRisePs) % PeriodPs);
    if (ph < EdgeGuardPs) d += EdgeGuardPs;
    else if (ph > PeriodPs - EdgeGuardPs) d += 2 * EdgeGuardPs;
    #(real'(d) / 1000.0);
  endtask

  initial begin
    int s;
    forever begin
      async_delay(2 * irq_gap_ps);
      if (irq_auto) begin
        s = $urandom_range(S - 1);
        irq_val[s] = !irq_val[s];
        // Sometimes a short glitch that may fall between two edges.
        if ($urandom_range(15) == 0) begin
          irq = irq_val;
          async_delay(PeriodPs / 2);
          irq_val[s] = !irq_val[s];
        end
        irq = irq_val;
      end
    end
  end

  always @(posedge clk) begin
    irq_smp  <= irq;
    edge_cnt <= edge_cnt + 1;
  end

  // Sets one source from a directed phase at a random time inside the next clock period.
  task automatic irq_set(input int s, input bit v);
    async_delay(PeriodPs - 2 * EdgeGuardPs);
    irq_val[s] = v;
    irq = irq_val;
    irq_edge = edge_cnt;
  endtask

  // ------------------------------- requests -----------------------------------------------
  function automatic rb_req_t mk(input rb_master_e mst, input int hart, input logic [31:0] base,
                                 input logic [11:0] off, input bit write, input logic [31:0] data,
                                 input logic [3:0] strb);
    rb_req_t r;
    r.master = mst;
    r.hart   = hart_id_t'(hart);
    r.addr   = base | {20'h0, off};
    r.write  = write;
    r.strb   = strb;
    r.wdata  = data;
    return r;
  endfunction

  task automatic iw(input logic [11:0] off, input logic [31:0] data);
    q_intc.push_back(mk(RB_MST_CC, 0, IntcBase, off, 1'b1, data, 4'hF));
  endtask

  task automatic ir(input logic [11:0] off);
    q_intc.push_back(mk(RB_MST_CC, 0, IntcBase, off, 1'b0, $urandom, 4'hF));
  endtask

  task automatic tw(input logic [11:0] off, input logic [31:0] data);
    q_tmr.push_back(mk(RB_MST_CC, 0, TimerBase, off, 1'b1, data, 4'hF));
  endtask

  task automatic tr(input logic [11:0] off);
    q_tmr.push_back(mk(RB_MST_CC, 0, TimerBase, off, 1'b0, $urandom, 4'hF));
  endtask

  function automatic logic [11:0] tgt(input int t, input logic [11:0] sub);
    return INTC_TARGET + 12'(IntcTargetStride * t) + sub;
  endfunction

  function automatic string kind_name(input idscp_ref_intc::kind_e k);
    case (k)
      idscp_ref_intc::R_PRIO: return "PRIO";
      idscp_ref_intc::R_PENDING: return "PENDING";
      idscp_ref_intc::R_EDGE: return "EDGE";
      idscp_ref_intc::R_BUSERR: return "BUSERR";
      idscp_ref_intc::R_TEN_LO: return "T_ENABLE_LO";
      idscp_ref_intc::R_TEN_HI: return "T_ENABLE_HI";
      idscp_ref_intc::R_TTHR: return "T_THRESHOLD";
      idscp_ref_intc::R_TCLAIM: return "T_CLAIM";
      idscp_ref_intc::R_MTIME_LO: return "MTIME_LO";
      idscp_ref_intc::R_MTIME_HI: return "MTIME_HI";
      idscp_ref_intc::R_MTIMECMP_LO: return "MTIMECMP_LO";
      idscp_ref_intc::R_MTIMECMP_HI: return "MTIMECMP_HI";
      idscp_ref_intc::R_MSIP: return "MSIP";
      default: return "error offset";
    endcase
  endfunction

  function automatic string req_cat(input rb_req_t r, input bit is_tmr);
    idscp_ref_intc::kind_e k;
    int idx;
    bit den;
    string cat;
    if (is_tmr) begin
      k   = m.tmr_kind(r.addr[11:0], idx);
      den = m.tmr_denied(r, k, idx);
    end else begin
      k   = m.intc_kind(r.addr[11:0], idx);
      den = m.intc_denied(r, k, idx);
    end
    cat = {r.write ? "write " : "read ", kind_name(k)};
    if (den && (k != idscp_ref_intc::R_NONE)) cat = {cat, " (denied)"};
    return cat;
  endfunction

  // ------------------------------- random generators --------------------------------------
  function automatic rb_master_e any_full_master();
    case ($urandom_range(
        3
    ))
      0: return RB_MST_EXT;
      1: return RB_MST_DBG;
      default: return RB_MST_CC;
    endcase
  endfunction

  function automatic rb_req_t gen_intc();
    rb_req_t r;
    int k;
    int t;
    int s;
    int n_in;
    rb_master_e mst;
    int hart;
    logic [11:0] off;
    bit wr;
    logic [31:0] d;
    logic [3:0] st;
    t = $urandom_range(N);
    mst = any_full_master();
    hart = 0;
    if ((t != 0) && ($urandom_range(2) == 0)) begin
      mst  = RB_MST_CMP;
      hart = t;
    end
    wr = 1'b1;
    d  = $urandom;
    st = 4'hF;
    k  = $urandom_range(99);
    if (k < 22) begin
      off = tgt(t, INTC_T_CLAIM);
      wr  = 1'b0;
    end else if (k < 40) begin
      // Complete: an in-service source by its owner, or a wrong one.
      n_in = 0;
      s = 0;
      for (int i = 0; i < S; i++) begin
        if (m.insvc[i] && ($urandom_range(n_in) == 0)) s = i;
        if (m.insvc[i]) n_in++;
      end
      if ((n_in != 0) && ($urandom_range(9) != 0)) begin
        t = int'(m.owner[s]);
        if ($urandom_range(7) == 0) t = $urandom_range(N);
      end else begin
        s = $urandom_range(63);
      end
      mst  = any_full_master();
      hart = 0;
      if ((t != 0) && ($urandom_range(1) == 0)) begin
        mst  = RB_MST_CMP;
        hart = t;
      end
      off = tgt(t, INTC_T_CLAIM);
      d[5:0] = 6'(s);
      st = 4'($urandom);
    end else if (k < 50) begin
      s   = $urandom_range(63);
      off = INTC_PRIO + 12'(4 * s);
      d   = ($urandom_range(5) == 0) ? 32'h0 : 32'($urandom_range(7, 1));
      if ($urandom_range(9) == 0) d = $urandom;
      if ($urandom_range(9) == 0) st = 4'($urandom);
      if ($urandom_range(9) == 0) begin
        mst  = RB_MST_CMP;
        hart = $urandom_range(N, 1);
      end
    end else if (k < 58) begin
      off = tgt(t, ($urandom_range(1) == 0) ? INTC_T_ENABLE_LO : INTC_T_ENABLE_HI);
      st  = ($urandom_range(2) == 0) ? 4'($urandom) : 4'hF;
    end else if (k < 62) begin
      off = tgt(t, INTC_T_THRESHOLD);
      d   = ($urandom_range(3) == 0) ? $urandom : 32'($urandom_range(3));
    end else if (k < 65) begin
      // EDGE changed only for sources of priority 0 (the chapter's rule).
      logic [63:0] p0;
      logic [63:0] nv;
      s  = $urandom_range(1);
      p0 = '0;
      for (int i = 0; i < 64; i++) p0[i] = (m.prio[i] == 0);
      nv = m.edge_mode ^ ({$urandom, $urandom} & p0);
      off = INTC_EDGE + 12'(4 * s);
      d = (s == 0) ? nv[31:0] : nv[63:32];
      mst = any_full_master();
      hart = 0;
    end else if (k < 69) begin
      off = INTC_BUSERR;
      if ($urandom_range(3) == 0) st = 4'($urandom);
      if (mst == RB_MST_CMP) d = ($urandom_range(1) == 0) ? 32'hFF : $urandom;
    end else if (k < 90) begin
      wr = 1'b0;
      case ($urandom_range(
          6
      ))
        0: off = INTC_PRIO + 12'(4 * $urandom_range(63));
        1: off = INTC_PENDING + 12'(4 * $urandom_range(1));
        2: off = INTC_EDGE + 12'(4 * $urandom_range(1));
        3: off = INTC_BUSERR;
        4: off = tgt(t, INTC_T_ENABLE_LO);
        5: off = tgt(t, INTC_T_ENABLE_HI);
        default: off = tgt(t, INTC_T_THRESHOLD);
      endcase
    end else if (k < 95) begin
      // Compute access to another target block, or to a block or offset that does not exist.
      wr   = 1'($urandom);
      mst  = RB_MST_CMP;
      hart = $urandom_range(N, 1);
      off  = tgt($urandom_range(7), 12'(4 * $urandom_range(7)));
    end else begin
      wr  = 1'($urandom);
      off = 12'(4 * $urandom_range(1023));
    end
    r = mk(mst, hart, IntcBase, off, wr, d, st);
    if ($urandom_range(15) == 0) r.addr[1:0] = 2'($urandom);
    return r;
  endfunction

  function automatic rb_req_t gen_tmr();
    rb_master_e mst;
    int h;
    int hart;
    int k;
    logic [11:0] off;
    bit wr;
    logic [31:0] d;
    logic [3:0] st;
    logic [63:0] tgt_t;
    h = $urandom_range(N);
    mst = any_full_master();
    hart = 0;
    if ((h != 0) && ($urandom_range(1) == 0)) begin
      mst  = RB_MST_CMP;
      hart = h;
    end
    tgt_t = m.mtime + 64'($urandom_range(80)) - 64'd10;
    wr = 1'b1;
    st = 4'hF;
    d = $urandom;
    k = $urandom_range(99);
    if (k < 25) begin
      off = TIMER_MTIMECMP + 12'(8 * h);
      d   = tgt_t[31:0];
    end else if (k < 35) begin
      off = TIMER_MTIMECMP + 12'(8 * h) + 12'h4;
      d   = ($urandom_range(7) == 0) ? $urandom : tgt_t[63:32];
      if ($urandom_range(7) == 0) st = 4'($urandom);
    end else if (k < 45) begin
      off = TIMER_MSIP + 12'(4 * h);
      if ($urandom_range(7) == 0) st = 4'($urandom);
    end else if (k < 50) begin
      // MTIME write near a carry of the low half.
      off = ($urandom_range(1) == 0) ? TIMER_MTIME_LO : TIMER_MTIME_HI;
      d   = (off == TIMER_MTIME_LO) ? 32'hFFFF_FFFF - 32'($urandom_range(40)) : $urandom;
      if ($urandom_range(3) == 0) begin
        mst  = RB_MST_CMP;
        hart = $urandom_range(N, 1);
      end
    end else if (k < 56) begin
      // Compute write to another hart's compare or MSIP.
      mst = RB_MST_CMP;
      hart = $urandom_range(N, 1);
      off = ($urandom_range(1) == 0) ? TIMER_MSIP + 12'(4 * $urandom_range(7)) :
          TIMER_MTIMECMP + 12'(4 * $urandom_range(15));
    end else if (k < 92) begin
      wr = 1'b0;
      if (mst == RB_MST_CMP) hart = $urandom_range(N, 1);
      case ($urandom_range(
          4
      ))
        0: off = TIMER_MTIME_LO;
        1: off = TIMER_MTIME_HI;
        2: off = TIMER_MTIMECMP + 12'(4 * $urandom_range(15));
        3: off = TIMER_MSIP + 12'(4 * $urandom_range(7));
        default: off = 12'(4 * $urandom_range(1023));
      endcase
    end else begin
      wr  = 1'($urandom);
      off = 12'(4 * $urandom_range(1023));
    end
    return mk(mst, hart, TimerBase, off, wr, d, st);
  endfunction

  // ------------------------------- output checks ------------------------------------------
  function automatic void check_reset_outputs();
    chk(rb_rsp_valid === 1'b0, "reset values", "rb_rsp_valid_o high in reset");
    chk(tmr_rsp_valid === 1'b0, "reset values", "tmr_rsp_valid_o high in reset");
    chk(meip === '0, "reset values", $sformatf("meip_o %b in reset", meip));
    chk(mtip === '0, "reset values", $sformatf("mtip_o %b in reset", mtip));
    chk(msip === '0, "reset values", $sformatf("msip_o %b in reset", msip));
    chk(bus_err_irq === '0, "reset values", $sformatf("bus_err_irq_o %b in reset", bus_err_irq));
    chk(mtime === '0, "reset values", $sformatf("mtime_o 0x%016h in reset", mtime));
    chk(voter_err.valid === 1'b0, "reset values", "voter_err_o.valid high in reset");
  endfunction

  // Voter event of this cycle: exactly one event in the cycle after each upset of a copy.
  function automatic void check_voter(input bit exp_v);
    err_event_t e;
    e = '0;
    e.valid = exp_v;
    e.src = ERR_SRC_INTC_VOTER;
    e.sev = SEV_CORRECTED;
    chk(voter_err.valid === exp_v, "voter_err_o.valid", $sformatf(
        "%b, expected %b (%s)", voter_err.valid, exp_v, exp_v ? ups_last : "no upset"));
    if (voter_err.valid === 1'b1) begin
      chk(voter_err === e, "voter_err_o fields", $sformatf("0x%0h, expected 0x%0h", voter_err, e));
      n_voter_events++;
    end
  endfunction

  function automatic void check_outputs();
    logic [7:0] e_meip;
    logic [7:0] e_mtip;
    e_meip = m.exp_meip();
    e_mtip = m.exp_mtip();
    chk(rb_ready === m.exp_ready(), "rb_req_ready_o", $sformatf(
        "%b, expected %b", rb_ready, m.exp_ready()));
    chk(tmr_ready === 1'b1, "tmr_req_ready_o", "not 1");
    chk(meip === e_meip[N:0], "meip_o", $sformatf("%b, expected %b", meip, e_meip[N:0]));
    chk(mtip === e_mtip[N:0], "mtip_o", $sformatf("%b, expected %b", mtip, e_mtip[N:0]));
    chk(msip === m.msip[N:0], "msip_o", $sformatf("%b, expected %b", msip, m.msip[N:0]));
    chk(bus_err_irq === m.buserr[N:0], "bus_err_irq_o", $sformatf(
        "%b, expected %b", bus_err_irq, m.buserr[N:0]));
    chk(mtime === m.mtime, "mtime_o", $sformatf("0x%016h, expected 0x%016h", mtime, m.mtime));
    chk(rb_rsp_valid === m.rsp_v, "rb_rsp_valid_o", $sformatf(
        "%b, expected %b (%s)", rb_rsp_valid, m.rsp_v, rsp_cat));
    if (m.rsp_v && (rb_rsp_valid === 1'b1)) begin
      chk(rb_rsp.error === m.rsp_err, {"INTC response error, ", rsp_cat}, $sformatf(
          "%b, expected %b", rb_rsp.error, m.rsp_err));
      chk(rb_rsp.rdata === m.rsp_rdata, {"INTC response data, ", rsp_cat}, $sformatf(
          "0x%08h, expected 0x%08h", rb_rsp.rdata, m.rsp_rdata));
      if ((rb_rsp.rdata !== m.rsp_rdata) && (rsp_cat == "read PENDING") && (n_errors < 20)) begin
        hist_dump({rb_rsp.rdata ^ m.rsp_rdata, rb_rsp.rdata ^ m.rsp_rdata});
      end
    end
    chk(tmr_rsp_valid === m.tmr_rsp_v, "tmr_rsp_valid_o", $sformatf(
        "%b, expected %b (%s)", tmr_rsp_valid, m.tmr_rsp_v, tmr_cat));
    if (m.tmr_rsp_v && (tmr_rsp_valid === 1'b1)) begin
      chk(tmr_rsp.error === m.tmr_rsp_err, {"TIMER response error, ", tmr_cat}, $sformatf(
          "%b, expected %b", tmr_rsp.error, m.tmr_rsp_err));
      chk(tmr_rsp.rdata === m.tmr_rsp_rdata, {"TIMER response data, ", tmr_cat}, $sformatf(
          "0x%08h, expected 0x%08h", tmr_rsp.rdata, m.tmr_rsp_rdata));
    end
  endfunction

  // ------------------------------- engine -------------------------------------------------
  logic [7:0] prev_meip;
  logic [7:0] prev_mtip;

  // Last cycles of the model's source state, printed with a PENDING mismatch.
  localparam int HistLen = 8;
  logic [63:0] h_sync[HistLen];
  logic [63:0] h_prev[HistLen];
  logic [63:0] h_pend[HistLen];
  logic [63:0] h_insvc[HistLen];
  logic [63:0] h_edge[HistLen];
  logic [63:0] h_prio0[HistLen];
  string h_req[HistLen];

  function automatic void hist_push(input string req_s);
    for (int i = HistLen - 1; i > 0; i--) begin
      h_sync[i]  = h_sync[i-1];
      h_prev[i]  = h_prev[i-1];
      h_pend[i]  = h_pend[i-1];
      h_insvc[i] = h_insvc[i-1];
      h_edge[i]  = h_edge[i-1];
      h_prio0[i] = h_prio0[i-1];
      h_req[i]   = h_req[i-1];
    end
    h_sync[0]  = m.sync2;
    h_prev[0]  = m.prev;
    h_pend[0]  = m.pending;
    h_insvc[0] = m.insvc;
    h_edge[0]  = m.edge_mode;
    for (int i = 0; i < 64; i++) h_prio0[0][i] = (m.prio[i] == 0);
    h_req[0] = req_s;
  endfunction

  function automatic void hist_dump(input logic [63:0] diff);
    for (int b = 0; b < 64; b++) begin
      if (diff[b]) begin
        for (int i = HistLen - 1; i >= 0; i--) begin
          $display("  source %0d, %0d cycles back: sync %b prev %b pending %b insvc %b edge %b", b,
                   i, h_sync[i][b], h_prev[i][b], h_pend[i][b], h_insvc[i][b], h_edge[i][b],
                   " prio0 %b  %s", h_prio0[i][b], h_req[i]);
        end
      end
    end
  endfunction

  task automatic step();
    logic [7:0] be;
    logic [7:0] e_meip;
    logic [7:0] e_mtip;
    idscp_ref_intc::kind_e k;
    int idx;
    be = '0;
    // Advance the model by the rising edge that ended the previous cycle.
    if (!in_reset) begin
      hist_push(cur_acc ? $sformatf(
                "%s 0x%03h 0x%08h strb %b",
                cur_r.write ? "W" : "R",
                cur_r.addr[11:0],
                cur_r.wdata,
                cur_r.strb
                ) : "");
      be[N:0] = cur_berr;
      m.step(cur_acc, cur_r, cur_tv, cur_tr, be, 64'(irq_smp));
      if (cur_acc && !m.claim_act) rsp_cat_q.push_back(req_cat(cur_r, 1'b0));
      if (cur_acc && m.claim_act) rsp_cat_q.push_back("claim");
      tmr_cat = cur_tv ? req_cat(cur_tr, 1'b1) : "none";
    end
    rsp_cat = "none";
    if (m.rsp_v && (rsp_cat_q.size() > 0)) rsp_cat = rsp_cat_q.pop_front();
    if (rst_ctl) begin
      if (in_reset) check_reset_outputs();
      if (m.claim_act || (cur_v && !cur_acc)) cv_reset_claim++;
      rst_n = 1'b0;
      m.reset();
      rsp_cat_q.delete();
      ups_expect = 1'b0;
      in_reset = 1'b1;
      cur_v = 1'b0;
      cur_acc = 1'b0;
      cur_tv = 1'b0;
      rb_valid = 1'b0;
      tmr_valid = 1'b0;
      rb_req = rb_req_t'({$urandom, $urandom, $urandom});
      tmr_req = rb_req_t'({$urandom, $urandom, $urandom});
      bus_err = (N + 1)'($urandom);
      cur_berr = '0;
      prev_meip = '0;
      prev_mtip = '0;
      cycle++;
      ->ev_cycle;
      return;
    end
    rst_n = 1'b1;
    in_reset = 1'b0;
    check_outputs();
    check_voter(ups_expect);
    if (ups_expect) n_voter_expected++;
    ups_expect = 1'b0;
    if (m.rsp_v && (rsp_cat == "claim") && (rb_rsp_valid === 1'b1)) claim_last = rb_rsp.rdata;
    e_meip = m.exp_meip();
    e_mtip = m.exp_mtip();
    for (int t = 0; t <= N; t++) if (e_meip[t] && !prev_meip[t]) cv_meip_rise++;
    for (int h = 0; h <= N; h++) if (e_mtip[h] && !prev_mtip[h]) cv_mtip_rise++;
    prev_meip = e_meip;
    prev_mtip = e_mtip;
    // Claim responses with valid clear while meip was high (spurious claims).
    if (m.rsp_v && (rsp_cat == "claim") && (m.rsp_rdata == 0)) cv_spurious++;
    // INTC request: a request not accepted is held.
    if (!(cur_v && !cur_acc)) begin
      cur_v = 1'b0;
      cur_r = rb_req_t'({$urandom, $urandom, $urandom});
      if (q_intc.size() > 0) begin
        cur_r = q_intc.pop_front();
        cur_v = 1'b1;
      end else if (rand_mode && ($urandom_range(99) < rand_rate)) begin
        cur_r = gen_intc();
        cur_v = 1'b1;
      end
    end else if (m.is_claim(cur_r) && m.claim_act) begin
      cv_race++;
      void'(m.intc_kind(cur_r.addr[11:0], idx));
      if (idx != m.claim_t) cv_race_targets++;
    end
    cur_acc = cur_v && m.exp_ready();
    if (cur_acc) begin
      k = m.intc_kind(cur_r.addr[11:0], idx);
      if (m.is_claim(cur_r)) begin
        if (last_claim_cycle >= 0) begin
          if (int'(cycle) - last_claim_cycle < lat_cc_min)
            lat_cc_min = int'(cycle) - last_claim_cycle;
          if (int'(cycle) - last_claim_cycle > lat_cc_max)
            lat_cc_max = int'(cycle) - last_claim_cycle;
        end
        last_claim_cycle = int'(cycle);
        if (cur_r.master == RB_MST_CMP) cv_cmp_own++;
      end
      if (m.intc_denied(cur_r, k, idx)) cv_denied++;
      if (cur_r.addr[1:0] != 0) cv_subword++;
    end
    rb_valid = cur_v;
    rb_req   = cur_r;
    // Timer request (ready always 1).
    cur_tv   = 1'b0;
    cur_tr   = rb_req_t'({$urandom, $urandom, $urandom});
    if (q_tmr.size() > 0) begin
      cur_tr = q_tmr.pop_front();
      cur_tv = 1'b1;
    end else if (rand_mode && ($urandom_range(99) < tmr_rate)) begin
      cur_tr = gen_tmr();
      cur_tv = 1'b1;
    end
    tmr_valid = cur_tv;
    tmr_req   = cur_tr;
    // Bus-error pulses.
    cur_berr  = '0;
    if (q_berr.size() > 0) cur_berr = q_berr.pop_front();
    else if (rand_mode && ($urandom_range(99) < berr_rate)) cur_berr = (N + 1)'($urandom);
    bus_err = cur_berr;
    cycle++;
    ->ev_cycle;
  endtask

  always @(negedge clk) step();

  // ------------------------------- upsets -------------------------------------------------
  // One upset of a copy: called right after the engine's step at a falling edge; forces copy
  // (0 a, 1 b, 2 c) of register idx to its value with bit bit_idx (modulo the width) inverted,
  // and releases it at the next rising edge, after which the copy is rewritten with the voted
  // value. The disagreement is seen at exactly one rising edge.
  logic [255:0] upset_val;

  `define TB_INTC_UPSET_COPY(PATH, COPY) \
  begin \
    upset_val = '0; \
    upset_val[$bits(u_dut.PATH.COPY)-1:0] = u_dut.PATH.COPY; \
    upset_val[bit_idx % $bits(u_dut.PATH.COPY)] = ~upset_val[bit_idx % $bits(u_dut.PATH.COPY)]; \
    force u_dut.PATH.COPY = upset_val[$bits(u_dut.PATH.COPY)-1:0]; \
    @(posedge clk); \
    release u_dut.PATH.COPY; \
  end

  `define TB_INTC_UPSET_REG(IDX, PATH) \
  IDX: begin \
    case (copy) \
      0: `TB_INTC_UPSET_COPY(PATH, copy_a_q) \
      1: `TB_INTC_UPSET_COPY(PATH, copy_b_q) \
      default: `TB_INTC_UPSET_COPY(PATH, copy_c_q) \
    endcase \
  end

  task automatic inject_copy(input int unsigned idx, input int unsigned copy,
                             input int unsigned bit_idx);
    ups_last = $sformatf(
        "upset of register %0d (%s) copy %0d bit %0d in cycle %0d",
        idx,
        upset_kind(
            idx
        ),
        copy,
        bit_idx,
        cycle
    );
    ups_n[idx]++;
    ups_total++;
    ups_expect = 1'b1;
    case (idx)
      `include "tb_intc_upset_paths.svh"
      default: ;
    endcase
  endtask

  function automatic string upset_kind(input int unsigned idx);
    if (idx <= 2) return "input filter sample";
    if (idx == 3) return "pending bit";
    if (idx <= 5) return "claim state (in service, owner)";
    if (idx <= 7) return "control (priority, edge)";
    if (idx == 8) return "record (bus-error latch)";
    if (idx <= 12) return "claim state (claim in flight)";
    if (idx <= 14) return "response register";
    if (idx <= 18) return "control (enable, threshold)";
    if (idx <= 24) return "search stage";
    if (idx <= 27) return "counter (mtime)";
    if (idx <= 32) return "timer compare, MSIP, mtip";
    if (idx <= 34) return "response register";
    return "voter event";
  endfunction

  // One upset of synchronizer stage (0 first flop, 1 second) of source s, for one cycle. The
  // stage is not triplicated: no event. tell_model: the model's stage takes the same wrong value
  // (for a source whose input changes nearby, where the wrong sample moves the filter's decision
  // by a cycle); otherwise the model is not told and nothing may change.
  task automatic inject_sync(input int stage, input int s, input bit tell_model);
    logic [S-1:0] v;
    $assertoff(0, u_dut.u_gateway.u_sync);
    if (tell_model) m.upset_sync(stage, s);
    if (stage == 0) begin
      v = u_dut.u_gateway.u_sync.meta_q;
      v[s] = !v[s];
      force u_dut.u_gateway.u_sync.meta_q = v;
      @(posedge clk);
      release u_dut.u_gateway.u_sync.meta_q;
    end else begin
      v = u_dut.u_gateway.u_sync.sync_q;
      v[s] = !v[s];
      force u_dut.u_gateway.u_sync.sync_q = v;
      @(posedge clk);
      release u_dut.u_gateway.u_sync.sync_q;
    end
    // The synchronizer's delay assertion sees the wrong value for up to two more edges.
    repeat (3) @(posedge clk);
    $asserton(0, u_dut.u_gateway.u_sync);
  endtask

  // Random upsets of copies under traffic: one every 4..40 cycles, never with a reset pending.
  initial begin
    forever begin
      @(ev_cycle);
      if (ups_random && !rst_ctl && !in_reset && ($urandom_range(20) == 0)) begin
        inject_copy($urandom_range(`TB_INTC_UPSET_NUM - 1), $urandom_range(2), $urandom);
        @(ev_cycle);
      end
    end
  end

  // ------------------------------- directed helpers ---------------------------------------
  task automatic cycles(input int n);
    repeat (n) @(ev_cycle);
  endtask

  // A request is queued, waiting or in flight. A request accepted in this cycle reaches the
  // model at the next step, so a claim accepted now counts as in flight.
  function automatic bit busy();
    bit claim_now;
    claim_now = cur_acc && m.is_claim(cur_r);
    return (q_intc.size() != 0) || (q_tmr.size() != 0) || (cur_v && !cur_acc) || m.claim_act ||
        claim_now;
  endfunction

  // Waits until every queued request is answered.
  task automatic drain();
    while (busy()) @(ev_cycle);
    cycles(2);
  endtask

  task automatic do_reset(input int n);
    rst_ctl = 1'b1;
    cycles(n);
    rst_ctl = 1'b0;
    cycles(1);
  endtask

  task automatic read_all();
    for (int s = 0; s < 64; s++) ir(INTC_PRIO + 12'(4 * s));
    ir(INTC_PENDING);
    ir(INTC_PENDING + 12'h4);
    ir(INTC_EDGE);
    ir(INTC_EDGE + 12'h4);
    ir(INTC_BUSERR);
    for (int t = 0; t < 8; t++) begin
      ir(tgt(t, INTC_T_ENABLE_LO));
      ir(tgt(t, INTC_T_ENABLE_HI));
      ir(tgt(t, INTC_T_THRESHOLD));
    end
    tr(TIMER_MTIME_LO);
    tr(TIMER_MTIME_HI);
    for (int h = 0; h < 8; h++) begin
      tr(TIMER_MTIMECMP + 12'(8 * h));
      tr(TIMER_MTIMECMP + 12'(8 * h) + 12'h4);
      tr(TIMER_MSIP + 12'(4 * h));
    end
    drain();
  endtask

  // Everything off: priorities, enables, thresholds, edges; every source in service completed.
  task automatic quiet();
    irq_auto = 1'b0;
    irq_val  = '0;
    irq      = '0;
    for (int s = 0; s < S; s++) iw(INTC_PRIO + 12'(4 * s), 32'h0);
    for (int t = 0; t <= N; t++) begin
      iw(tgt(t, INTC_T_ENABLE_LO), 32'h0);
      iw(tgt(t, INTC_T_ENABLE_HI), 32'h0);
      iw(tgt(t, INTC_T_THRESHOLD), 32'h0);
    end
    drain();
    cycles(6);
    iw(INTC_EDGE, 32'h0);
    iw(INTC_EDGE + 12'h4, 32'h0);
    drain();
    for (int s = 0; s < S; s++) begin
      if (m.insvc[s]) iw(tgt(int'(m.owner[s]), INTC_T_CLAIM), 32'(s));
    end
    drain();
    cycles(8);
  endtask

  // ------------------------------- directed phases ----------------------------------------
  task automatic dir_reset_values();
    phase = "reset values";
    read_all();
    for (int t = 0; t <= N; t++) ir(tgt(t, INTC_T_CLAIM));  // nothing pending: rdata 0
    drain();
  endtask

  task automatic dir_holes();
    int idx;
    phase = "error offsets";
    for (int o = 0; o < 1024; o++) begin
      if (m.intc_kind(12'(4 * o), idx) == idscp_ref_intc::R_NONE) begin
        q_intc.push_back(mk(any_full_master(), 0, IntcBase, 12'(4 * o), 1'b1, '1, 4'hF));
        q_intc.push_back(mk(any_full_master(), 0, IntcBase, 12'(4 * o), 1'b0, '1, 4'hF));
      end
      if (m.tmr_kind(12'(4 * o), idx) == idscp_ref_intc::R_NONE) begin
        q_tmr.push_back(mk(any_full_master(), 0, TimerBase, 12'(4 * o), 1'b1, '1, 4'hF));
        q_tmr.push_back(mk(any_full_master(), 0, TimerBase, 12'(4 * o), 1'b0, '1, 4'hF));
      end
    end
    drain();
    read_all();
  endtask

  task automatic dir_strobes_slots();
    phase = "strobes and slots that do not exist";
    for (int s = 0; s < 64; s++) iw(INTC_PRIO + 12'(4 * s), 32'hFFFF_FFF0 | 32'(s % 8));
    q_intc.push_back(mk(RB_MST_CC, 0, IntcBase, INTC_PRIO, 1'b1, 32'h7, 4'hE));  // no strobe 0
    iw(INTC_EDGE, 32'hFFFF_FFFF);
    iw(INTC_EDGE + 12'h4, 32'hFFFF_FFFF);
    q_intc.push_back(mk(RB_MST_EXT, 0, IntcBase, INTC_EDGE, 1'b1, 32'h0, 4'b0101));
    q_intc.push_back(mk(RB_MST_DBG, 0, IntcBase, INTC_PENDING, 1'b1, 32'hFFFF_FFFF, 4'hF));
    for (int t = 0; t <= N; t++) begin
      iw(tgt(t, INTC_T_ENABLE_LO), 32'hFFFF_FFFF);
      iw(tgt(t, INTC_T_ENABLE_HI), 32'hFFFF_FFFF);
      q_intc.push_back(
          mk(RB_MST_CC, 0, IntcBase, tgt(t, INTC_T_ENABLE_LO), 1'b1, 32'h0, 4'(1 << (t % 4))));
      iw(tgt(t, INTC_T_THRESHOLD), 32'hFFFF_FFF8 | 32'(t));
      q_intc.push_back(mk(RB_MST_CC, 0, IntcBase, tgt(t, INTC_T_THRESHOLD), 1'b1, 32'h7, 4'hE));
    end
    // Completes of sources that do not exist or are not in service: ignored, no error.
    iw(tgt(0, INTC_T_CLAIM), 32'd63);
    iw(tgt(0, INTC_T_CLAIM), 32'hFFFF_FFC5);
    for (int h = 0; h <= N; h++) begin
      tw(TIMER_MTIMECMP + 12'(8 * h), 32'h1234_0000 + 32'(h));
      q_tmr.push_back(mk(
                      RB_MST_CC,
                      0,
                      TimerBase,
                      TIMER_MTIMECMP + 12'(8 * h) + 12'h4,
                      1'b1,
                      32'hA5A5_A5A5,
                      4'(1 << (h % 4))
                      ));
      q_tmr.push_back(mk(RB_MST_CC, 0, TimerBase, TIMER_MSIP + 12'(4 * h), 1'b1, 32'h1, 4'hE));
    end
    drain();
    read_all();
    for (int h = 0; h <= N; h++) begin
      tw(TIMER_MTIMECMP + 12'(8 * h), 32'hFFFF_FFFF);
      tw(TIMER_MTIMECMP + 12'(8 * h) + 12'h4, 32'hFFFF_FFFF);
    end
    drain();
    quiet();
    read_all();
  endtask

  task automatic dir_access_rules();
    phase = "access rules of every master";
    // A compute hart: every target block, the shared registers, every timer slot.
    for (int h = 1; h <= N; h++) begin
      for (int t = 0; t < 8; t++) begin
        for (int sub = 0; sub < 4; sub++) begin
          q_intc.push_back(mk(RB_MST_CMP, h, IntcBase, tgt(t, 12'(4 * sub)), 1'b0, 0, 4'hF));
          q_intc.push_back(mk(
                           RB_MST_CMP,
                           h,
                           IntcBase,
                           tgt(
                               t, 12'(4 * sub)
                           ),
                           1'b1,
                           (sub == 3) ? 32'h0 : 32'h0000_00F1 + 32'(h << 8),
                           4'hF
                           ));
          q_intc.push_back(mk(RB_MST_CMP, h, IntcBase, tgt(t, 12'(4 * sub)), 1'b0, 0, 4'hF));
        end
      end
      q_intc.push_back(mk(RB_MST_CMP, h, IntcBase, INTC_PRIO + 12'(4 * h), 1'b1, 32'h7, 4'hF));
      q_intc.push_back(mk(RB_MST_CMP, h, IntcBase, INTC_PRIO + 12'(4 * h), 1'b0, 0, 4'hF));
      q_intc.push_back(mk(RB_MST_CMP, h, IntcBase, INTC_EDGE, 1'b1, 32'hFFFF_FFFF, 4'hF));
      q_intc.push_back(mk(RB_MST_CMP, h, IntcBase, INTC_EDGE, 1'b0, 0, 4'hF));
      q_intc.push_back(mk(RB_MST_CMP, h, IntcBase, INTC_PENDING, 1'b0, 0, 4'hF));
      q_tmr.push_back(mk(RB_MST_CMP, h, TimerBase, TIMER_MTIME_LO, 1'b1, 32'h0, 4'hF));
      q_tmr.push_back(mk(RB_MST_CMP, h, TimerBase, TIMER_MTIME_HI, 1'b1, 32'h7, 4'hF));
      for (int g = 0; g < 8; g++) begin
        q_tmr.push_back(
            mk(RB_MST_CMP, h, TimerBase, TIMER_MTIMECMP + 12'(8 * g), 1'b1, 32'h100 * 32'(h), 4'hF
            ));
        q_tmr.push_back(
            mk(RB_MST_CMP, h, TimerBase, TIMER_MTIMECMP + 12'(8 * g) + 12'h4, 1'b1, 32'h0, 4'hF));
        q_tmr.push_back(mk(RB_MST_CMP, h, TimerBase, TIMER_MSIP + 12'(4 * g), 1'b1, 32'h1, 4'hF));
        q_tmr.push_back(mk(RB_MST_CMP, h, TimerBase, TIMER_MTIMECMP + 12'(8 * g), 1'b0, 0, 4'hF));
        q_tmr.push_back(mk(RB_MST_CMP, h, TimerBase, TIMER_MSIP + 12'(4 * g), 1'b0, 0, 4'hF));
      end
      drain();
    end
    // Other masters reach every target block and every timer slot.
    for (int t = 0; t <= N; t++) begin
      q_intc.push_back(mk(RB_MST_EXT, 0, IntcBase, tgt(t, INTC_T_ENABLE_HI), 1'b1, 32'h5, 4'hF));
      q_intc.push_back(mk(RB_MST_DBG, 0, IntcBase, tgt(t, INTC_T_ENABLE_HI), 1'b0, 0, 4'hF));
      q_tmr.push_back(mk(RB_MST_DBG, 0, TimerBase, TIMER_MSIP + 12'(4 * t), 1'b1, 32'h0, 4'hF));
      q_tmr.push_back(mk(RB_MST_EXT, 0, TimerBase, TIMER_MTIMECMP + 12'(8 * t), 1'b1, '1, 4'hF));
      q_tmr.push_back(mk(RB_MST_EXT, 0, TimerBase, TIMER_MTIMECMP + 12'(8 * t) + 4, 1'b1, '1, 4'hF
                      ));
    end
    drain();
    read_all();
    quiet();
  endtask

  // Input edge to meip, write to meip, claim to claim and claim to meip, measured on the
  // design's outputs (the model checks the exact cycle as well).
  task automatic dir_latency();
    int c0;
    int s;
    phase = "latencies";
    iw(tgt(0, INTC_T_THRESHOLD), 32'h0);
    for (int i = 0; i < 24; i++) begin
      s = $urandom_range(S - 1);
      iw(INTC_PRIO + 12'(4 * s), 32'h3);
      iw((s < 32) ? tgt(0, INTC_T_ENABLE_LO) : tgt(0, INTC_T_ENABLE_HI), 32'(1 << (s % 32)));
      drain();
      cycles(6);
      @(ev_cycle);
      irq_set(s, 1'b1);
      c0 = int'(irq_edge);
      @(ev_cycle);
      while ((meip[0] !== 1'b1) && (int'(edge_cnt) - c0 < 40)) @(ev_cycle);
      if (int'(edge_cnt) - c0 < lat_irq_min) lat_irq_min = int'(edge_cnt) - c0;
      if (int'(edge_cnt) - c0 > lat_irq_max) lat_irq_max = int'(edge_cnt) - c0;
      // Claim and claim to meip.
      ir(tgt(0, INTC_T_CLAIM));
      while (!(cur_acc && m.is_claim(cur_r))) @(ev_cycle);
      c0 = int'(edge_cnt);
      while ((meip[0] !== 1'b0) && (int'(edge_cnt) - c0 < 40)) @(ev_cycle);
      lat_cm = int'(edge_cnt) - c0;
      irq_set(s, 1'b0);
      cycles(4);
      iw(tgt(0, INTC_T_CLAIM), 32'(s));
      iw(INTC_PRIO + 12'(4 * s), 32'h0);
      drain();
    end
    // Write to meip: an enable write with the source pending.
    s = 0;
    iw(INTC_PRIO, 32'h5);
    irq_set(0, 1'b1);
    cycles(8);
    iw(tgt(0, INTC_T_ENABLE_LO), 32'h1);
    while (!(cur_acc && (cur_r.addr[11:0] == tgt(0, INTC_T_ENABLE_LO)))) @(ev_cycle);
    c0 = int'(edge_cnt);
    while ((meip[0] !== 1'b1) && (int'(edge_cnt) - c0 < 40)) @(ev_cycle);
    lat_wr = int'(edge_cnt) - c0;
    irq_set(0, 1'b0);
    iw(INTC_PRIO, 32'h0);
    drain();
    chk((lat_irq_min >= ExpIrqToMeip) && (lat_irq_max <= ExpIrqToMeip + 1), "latency bounds",
        $sformatf(
        "input to meip %0d..%0d cycles, chapter %0d (+1 asynchronous)",
        lat_irq_min,
        lat_irq_max,
        ExpIrqToMeip
        ));
    chk(lat_wr == ExpWriteToMeip, "latency bounds", $sformatf(
        "write to meip %0d cycles, chapter %0d", lat_wr, ExpWriteToMeip));
    chk(lat_cm == ExpClaimToMeip, "latency bounds", $sformatf(
        "claim to meip %0d cycles, chapter %0d", lat_cm, ExpClaimToMeip));
    quiet();
  endtask

  // Level and edge gateways with claims from several targets in consecutive cycles.
  task automatic dir_gateways_races();
    int s0;
    int s1;
    phase = "gateways and claim races";
    // Several level sources, all targets enabled for all, claims back to back from every target.
    for (int s = 0; s < S; s++) iw(INTC_PRIO + 12'(4 * s), 32'(1 + (s % 7)));
    for (int t = 0; t <= N; t++) begin
      iw(tgt(t, INTC_T_ENABLE_LO), 32'hFFFF_FFFF);
      iw(tgt(t, INTC_T_ENABLE_HI), 32'hFFFF_FFFF);
    end
    drain();
    for (int s = 0; s < S; s += 3) irq_set(s, 1'b1);
    cycles(8);
    for (int round = 0; round < 4; round++) begin
      for (int t = 0; t <= N; t++) begin
        if ((t != 0) && (round % 2 == 1)) begin
          q_intc.push_back(mk(RB_MST_CMP, t, IntcBase, tgt(t, INTC_T_CLAIM), 1'b0, 0, 4'hF));
        end else begin
          q_intc.push_back(mk(any_full_master(), 0, IntcBase, tgt(t, INTC_T_CLAIM), 1'b0, 0, 4'hF));
        end
      end
    end
    drain();
    ir(INTC_PENDING);
    ir(INTC_PENDING + 12'h4);
    drain();
    // Complete everything: level sources still high become pending again.
    for (int s = 0; s < S; s++) if (m.insvc[s]) iw(tgt(int'(m.owner[s]), INTC_T_CLAIM), 32'(s));
    ir(INTC_PENDING);
    drain();
    // A level source that falls between the claim and its commit: claim returns 0 or another.
    s0 = S - 1;
    quiet();
    iw(INTC_PRIO + 12'(4 * s0), 32'h7);
    iw(tgt(0, INTC_T_ENABLE_LO), '1);
    iw(tgt(0, INTC_T_ENABLE_HI), '1);
    drain();
    for (int d = 0; d < 6; d++) begin
      irq_set(s0, 1'b1);
      cycles(8);
      ir(tgt(0, INTC_T_CLAIM));
      cycles(d);
      irq_set(s0, 1'b0);
      drain();
      cycles(4);
      if (m.insvc[s0]) iw(tgt(0, INTC_T_CLAIM), 32'(s0));
      drain();
    end
    // Edge sources: edges in service, merged edges, edges in the commit cycle.
    quiet();
    s0 = 1;
    s1 = S - 2;
    iw(INTC_EDGE, 32'h2 | ((s1 < 32) ? 32'(1 << s1) : 32'h0));
    iw(INTC_EDGE + 12'h4, (s1 >= 32) ? 32'(1 << (s1 - 32)) : 32'h0);
    drain();
    iw(INTC_PRIO + 12'(4 * s0), 32'h2);
    iw(INTC_PRIO + 12'(4 * s1), 32'h2);
    iw(tgt(N, INTC_T_ENABLE_LO), '1);
    iw(tgt(N, INTC_T_ENABLE_HI), '1);
    drain();
    for (int d = 0; d < 8; d++) begin
      for (int p = 0; p < 3; p++) begin  // merged edges
        irq_set(s0, 1'b1);
        cycles(2);
        irq_set(s0, 1'b0);
        cycles(2);
      end
      cycles(6);
      q_intc.push_back(mk(RB_MST_CMP, N, IntcBase, tgt(N, INTC_T_CLAIM), 1'b0, 0, 4'hF));
      cycles(d);
      irq_set(s0, 1'b1);  // near the commit cycle, or in service
      cycles(3);
      irq_set(s0, 1'b0);
      cycles(8);
      ir(INTC_PENDING);
      q_intc.push_back(mk(RB_MST_CMP, N, IntcBase, tgt(N, INTC_T_CLAIM), 1'b0, 0, 4'hF));
      drain();
      iw(tgt(N, INTC_T_CLAIM), 32'(s0));
      iw(tgt(N, INTC_T_CLAIM), 32'(s0));  // second complete: not in service, ignored
      ir(INTC_PENDING);
      q_intc.push_back(mk(RB_MST_CMP, N, IntcBase, tgt(N, INTC_T_CLAIM), 1'b0, 0, 4'hF));
      drain();
      for (int s = 0; s < S; s++) if (m.insvc[s]) iw(tgt(int'(m.owner[s]), INTC_T_CLAIM), 32'(s));
      drain();
    end
    // Completes by a target that does not own the source.
    irq_set(s1, 1'b1);
    cycles(8);
    ir(tgt(N, INTC_T_CLAIM));
    drain();
    for (int t = 0; t < N; t++) iw(tgt(t, INTC_T_CLAIM), 32'(s1));
    ir(INTC_PENDING);
    ir(INTC_PENDING + 12'h4);
    iw(tgt(N, INTC_T_CLAIM), 32'(s1));
    drain();
    quiet();
  endtask

  task automatic dir_buserr();
    phase = "bus-error latch";
    for (int h = 0; h <= N; h++) begin
      q_berr.push_back((N + 1)'(1 << h));
      q_berr.push_back('0);
    end
    cycles(2 * N + 4);
    ir(INTC_BUSERR);
    // A compute hart's write of all ones clears its own bit only (never bit 0).
    for (int h = 1; h <= N; h++) begin
      q_intc.push_back(mk(RB_MST_CMP, h, IntcBase, INTC_BUSERR, 1'b1, 32'hFF, 4'hF));
      ir(INTC_BUSERR);
    end
    drain();
    q_berr.push_back('1);
    cycles(3);
    q_intc.push_back(mk(RB_MST_CC, 0, IntcBase, INTC_BUSERR, 1'b1, 32'hFF, 4'hE));  // no strobe
    iw(INTC_BUSERR, 32'h2);
    ir(INTC_BUSERR);
    drain();
    // A pulse in the cycle of the clearing write keeps the bit set.
    iw(INTC_BUSERR, 32'hFF);
    q_berr.push_back('1);
    drain();
    ir(INTC_BUSERR);
    iw(INTC_BUSERR, 32'hFF);
    drain();
  endtask

  task automatic dir_timer();
    phase = "timer";
    tw(TIMER_MTIME_LO, 32'hFFFF_FFF0);
    tw(TIMER_MTIME_HI, 32'h0000_0007);
    cycles(12);
    tr(TIMER_MTIME_LO);
    tr(TIMER_MTIME_HI);
    cycles(30);
    // A write of one half in the cycle of the carry.
    tw(TIMER_MTIME_LO, 32'hFFFF_FFFE);
    tw(TIMER_MTIME_HI, 32'h0000_0100);
    tw(TIMER_MTIME_HI, 32'h0000_0200);
    tr(TIMER_MTIME_HI);
    cycles(10);
    tw(TIMER_MTIME_LO, 32'hFFFF_FFFF);
    tw(TIMER_MTIME_LO, 32'h0000_0010);
    cycles(10);
    q_tmr.push_back(mk(RB_MST_CC, 0, TimerBase, TIMER_MTIME_LO, 1'b1, 32'hFF00_0000, 4'b1000));
    cycles(4);
    // Compare: every hart at a few cycles ahead.
    for (int h = 0; h <= N; h++) begin
      tw(TIMER_MTIMECMP + 12'(8 * h) + 12'h4, m.mtime[63:32]);
      tw(TIMER_MTIMECMP + 12'(8 * h), m.mtime[31:0] + 32'(20 + 3 * h));
    end
    cycles(60);
    for (int h = 0; h <= N; h++) begin
      tw(TIMER_MSIP + 12'(4 * h), 32'h1);
      tw(TIMER_MSIP + 12'(4 * h), 32'h0);
      tw(TIMER_MTIMECMP + 12'(8 * h), 32'hFFFF_FFFF);
      tw(TIMER_MTIMECMP + 12'(8 * h) + 12'h4, 32'hFFFF_FFFF);
    end
    drain();
    read_all();
  endtask

  // ------------------------------- upset phases -------------------------------------------
  // Every register of the table, every copy, twice, under random traffic.
  task automatic dir_upsets();
    phase = "upsets of copies";
    quiet();
    random_config();
    drain();
    irq_auto  = 1'b1;
    rand_mode = 1'b1;
    rand_rate = 60;
    tmr_rate  = 30;
    berr_rate = 2;
    for (int unsigned idx = 0; idx < `TB_INTC_UPSET_NUM; idx++) begin
      for (int unsigned copy = 0; copy < 3; copy++) begin
        repeat (2) begin
          @(ev_cycle);
          inject_copy(idx, copy, $urandom);
          cycles($urandom_range(4, 1));
        end
      end
    end
    rand_mode = 1'b0;
    drain();
    read_all();
    quiet();
  endtask

  // Synchronizer upsets of sources whose inputs stay at a random level: nothing may change (the
  // model is not told) and no event may fire.
  task automatic dir_sync_stable();
    phase = "synchronizer upsets, stable inputs";
    random_config();
    drain();
    irq_val = '0;
    for (int s = 0; s < S; s++) irq_val[s] = 1'($urandom);
    irq = irq_val;
    cycles(8);
    rand_mode = 1'b1;
    rand_rate = 40;
    repeat (400) begin
      @(ev_cycle);
      inject_sync($urandom_range(1), $urandom_range(S - 1), 1'b0);
      ups_sync_stable++;
      cycles($urandom_range(3));
    end
    rand_mode = 1'b0;
    drain();
    ir(INTC_PENDING);
    ir(INTC_PENDING + 12'h4);
    drain();
    quiet();
  endtask

  // An edge source pulses for the chapter's minimum width (MinPulse samples, driven half a cycle
  // before the rising edges), and one synchronizer stage of it is flipped for one cycle at every
  // offset from before the pulse to after it. The model takes the same wrong sample; the pulse
  // must still give exactly one request: a claim returns the source, the next claim after its
  // complete returns nothing.
  task automatic dir_sync_pulse();
    int s;
    phase = "synchronizer upsets around a minimum-width pulse";
    quiet();
    for (int stage = 0; stage < 2; stage++) begin
      for (int off = 0; off <= MinPulse + 2; off++) begin
        s = $urandom_range(S - 1);
        iw((s < 32) ? INTC_EDGE : INTC_EDGE + 12'h4, 32'(1 << (s % 32)));
        iw(INTC_PRIO + 12'(4 * s), 32'h5);
        iw((s < 32) ? tgt(0, INTC_T_ENABLE_LO) : tgt(0, INTC_T_ENABLE_HI), 32'(1 << (s % 32)));
        drain();
        cycles(4);
        for (int j = 0; j < MinPulse + 6; j++) begin
          if (j == 0) irq_val[s] = 1'b1;
          if (j == MinPulse) irq_val[s] = 1'b0;
          irq = irq_val;
          if (j == off) begin
            fork
              inject_sync(stage, s, 1'b1);
            join_none
          end
          @(ev_cycle);
        end
        ups_sync_pulse++;
        cycles(8);
        claim_last = 32'hDEAD_BEEF;
        ir(tgt(0, INTC_T_CLAIM));
        drain();
        chk(claim_last == (ClaimValid | 32'(s)), "minimum-width pulse with a synchronizer upset",
            $sformatf("stage %0d offset %0d source %0d: claim 0x%08h", stage, off, s, claim_last));
        iw(tgt(0, INTC_T_CLAIM), 32'(s));
        ir(tgt(0, INTC_T_CLAIM));
        drain();
        chk(claim_last == 32'h0, "minimum-width pulse with a synchronizer upset", $sformatf(
            "stage %0d offset %0d source %0d: second claim 0x%08h", stage, off, s, claim_last));
        iw(INTC_PRIO + 12'(4 * s), 32'h0);
        iw((s < 32) ? tgt(0, INTC_T_ENABLE_LO) : tgt(0, INTC_T_ENABLE_HI), 32'h0);
        drain();
        cycles(4);
        iw(INTC_EDGE, 32'h0);
        iw(INTC_EDGE + 12'h4, 32'h0);
        drain();
      end
    end
    quiet();
  endtask

  // ------------------------------- random phase -------------------------------------------
  task automatic random_config();
    // Random priorities, enables and thresholds; edge bits only where the priority is 0.
    for (int s = 0; s < S; s++) iw(INTC_PRIO + 12'(4 * s), 32'h0);
    drain();
    cycles(4);
    iw(INTC_EDGE, $urandom);
    iw(INTC_EDGE + 12'h4, $urandom);
    for (int s = 0; s < S; s++) iw(INTC_PRIO + 12'(4 * s), 32'($urandom_range(7)));
    for (int t = 0; t <= N; t++) begin
      iw(tgt(t, INTC_T_ENABLE_LO), $urandom);
      iw(tgt(t, INTC_T_ENABLE_HI), $urandom);
      iw(tgt(t, INTC_T_THRESHOLD), 32'($urandom_range(2)));
    end
  endtask

  task automatic random_phase();
    int unsigned done;
    int unsigned next_reset;
    phase = "random";
    random_config();
    drain();
    irq_auto = 1'b1;
    rand_mode = 1'b1;
    ups_random = 1'b1;
    done = 0;
    next_reset = $urandom_range(ResetGapMax, ResetGapMin);
    while (done < RandomCycles) begin
      rand_rate  = $urandom_range(100, 20);
      tmr_rate   = $urandom_range(60, 5);
      berr_rate  = $urandom_range(5);
      irq_gap_ps = $urandom_range(3000, 100);
      repeat (500) begin
        @(ev_cycle);
        done++;
        if (done == next_reset) begin
          rst_ctl = 1'b1;
          cycles($urandom_range(4, 2));
          rst_ctl = 1'b0;
          next_reset = done + $urandom_range(ResetGapMax, ResetGapMin);
          rand_mode = 1'b0;
          random_config();
          drain();
          rand_mode = 1'b1;
        end
      end
    end
    rand_mode  = 1'b0;
    ups_random = 1'b0;
    drain();
    read_all();
  endtask

  // ------------------------------- end of test --------------------------------------------
  function automatic bit checks_ran();
    string need[$];
    bit ok;
    need = '{
        "reset values",
        "rb_req_ready_o",
        "tmr_req_ready_o",
        "meip_o",
        "mtip_o",
        "msip_o",
        "bus_err_irq_o",
        "mtime_o",
        "rb_rsp_valid_o",
        "tmr_rsp_valid_o",
        "latency bounds",
        "INTC response data, claim",
        "INTC response error, claim",
        "voter_err_o.valid",
        "voter_err_o fields",
        "minimum-width pulse with a synchronizer upset"
    };
    ok = 1'b1;
    foreach (need[i]) begin
      if (!chk_n.exists(need[i])) begin
        $display("check category without any check: %s", need[i]);
        ok = 1'b0;
      end
    end
    return ok;
  endfunction

  task automatic finish();
    bit cov_ok;
    bit cov_ups;
    bit ran_ok;
    int unsigned total;
    total   = 0;
    cov_ups = 1'b1;
    $display("checks per category:");
    foreach (chk_n[key]) begin
      $display("  %9d  %s", chk_n[key], key);
      total += chk_n[key];
    end
    $display("checks per phase:");
    foreach (phase_n[key]) $display("  %9d  %s", phase_n[key], key);
    $display("checks: %0d", total);
    $display("latency: irq_i change to meip_o %0d..%0d cycles (chapter %0d, +1 asynchronous)",
             lat_irq_min, lat_irq_max, ExpIrqToMeip);
    $display("latency: enable write to meip_o %0d cycles (chapter %0d)", lat_wr, ExpWriteToMeip);
    $display("latency: claim to meip_o low %0d cycles (chapter %0d)", lat_cm, ExpClaimToMeip);
    $display("latency: claim to next claim accepted %0d..%0d cycles (chapter at least %0d)",
             lat_cc_min, lat_cc_max, ExpClaimToClaim);
    $display("coverage: claims %0d (valid %0d, lost before the commit %0d, spurious %0d)",
             m.n_claims, m.n_claims_valid, m.n_claims_lost, cv_spurious);
    $display("coverage: claims waiting for a claim in flight %0d (other target %0d)", cv_race,
             cv_race_targets);
    $display("coverage: completes %0d (ignored %0d), compute claims of own target %0d",
             m.n_completes, m.n_completes_ignored, cv_cmp_own);
    $display("coverage: edges in service %0d, edges in the commit cycle %0d", m.n_edge_in_service,
             m.n_edge_at_commit);
    $display("coverage: bus error against its clear %0d, error responses %0d, sub-word %0d",
             m.n_buserr_set_clr, cv_denied, cv_subword);
    $display("coverage: meip rises %0d, mtip rises %0d, resets with a claim in flight %0d",
             cv_meip_rise, cv_mtip_rise, cv_reset_claim);
    $display("upsets: %0d of copies (%0d voter events, %0d expected); synchronizer stages: %0d",
             ups_total, n_voter_events, n_voter_expected, ups_sync_stable,
             " with a stable input, %0d around a minimum-width pulse", ups_sync_pulse);
    for (int unsigned i = 0; i < `TB_INTC_UPSET_NUM; i++) begin
      if (ups_n[i] == 0) begin
        $display("coverage: register %0d (%s) never upset", i, upset_kind(i));
        cov_ups = 1'b0;
      end
    end
    chk(n_voter_events == n_voter_expected, "voter_err_o.valid", $sformatf(
        "%0d events for %0d upsets", n_voter_events, n_voter_expected));
    chk(lat_cc_min == ExpClaimToClaim, "latency bounds", $sformatf(
        "claim to next claim min %0d, chapter %0d", lat_cc_min, ExpClaimToClaim));
    cov_ok = (m.n_claims_valid > 500) && (m.n_claims_lost > 0) && (cv_spurious > 10) &&
        (cv_race > 50) && (cv_race_targets > 10) && (m.n_completes_ignored > 10) &&
        (m.n_edge_in_service > 10) && (m.n_edge_at_commit > 0) && (m.n_buserr_set_clr > 0) &&
        (cv_denied > 100) && (cv_subword > 20) && (cv_meip_rise > 100) && (cv_mtip_rise > 50) &&
        (cv_reset_claim > 0) && (cv_cmp_own > 20) && cov_ups && (n_voter_expected > 1000) &&
        (ups_sync_stable >= 400) && (ups_sync_pulse == 2 * (MinPulse + 3));
    ran_ok = checks_ran();
    if (n_errors != 0) begin
      $display("mismatches per phase and check:");
      foreach (cat_n[key]) $display("  %6d  %s", cat_n[key], key);
      $display("TEST FAILED: %0d mismatches in %0d checks", n_errors, total);
      $fatal(1, "tb_intc: mismatches");
    end
    if (!ran_ok) begin
      $display("TEST FAILED: a check category did not run");
      $fatal(1, "tb_intc: checks not run");
    end
    if (!cov_ok) begin
      $display("TEST FAILED: coverage goals not reached");
      $fatal(1, "tb_intc: coverage");
    end
    $display("TEST PASSED");
    $finish;
  endtask

  initial begin
    m = new(S, N);
    cycle = 0;
    edge_cnt = 0;
    irq_edge = 0;
    n_errors = 0;
    phase = "reset";
    rst_ctl = 1'b1;
    in_reset = 1'b1;
    rst_n = 1'b0;
    rand_mode = 1'b0;
    rand_rate = 50;
    tmr_rate = 20;
    berr_rate = 2;
    cur_v = 1'b0;
    cur_acc = 1'b0;
    cur_tv = 1'b0;
    cur_berr = '0;
    rb_valid = 1'b0;
    tmr_valid = 1'b0;
    bus_err = '0;
    ups_expect = 1'b0;
    ups_random = 1'b0;
    ups_total = 0;
    ups_sync_stable = 0;
    ups_sync_pulse = 0;
    n_voter_events = 0;
    n_voter_expected = 0;
    ups_last = "";
    claim_last = '0;
    foreach (ups_n[i]) ups_n[i] = 0;
    lat_irq_min = 1000;
    lat_irq_max = -1;
    lat_cc_min = 1000;
    lat_cc_max = -1;
    lat_wr = -1;
    lat_cm = -1;
    last_claim_cycle = -1;
    cycles(4);
    rst_ctl = 1'b0;
    cycles(2);
    $display("tb_intc: %0d sources, %0d compute harts", S, N);
    dir_reset_values();
    dir_holes();
    dir_strobes_slots();
    dir_access_rules();
    dir_latency();
    dir_gateways_races();
    dir_buserr();
    dir_timer();
    dir_upsets();
    dir_sync_stable();
    dir_sync_pulse();
    last_claim_cycle = -1;
    random_phase();
    finish();
  end

endmodule
