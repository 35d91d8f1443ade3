// tb_axim: unit test of idscp_axim_top against a reference written from the AXI manager chapter.
// Seven memory-port sources issue random requests (single reads of every size, 4-beat wrapping
// refills, writes with strobes; random hart, epoch and tag, sometimes a busy ID) with random valid
// timing. An AXI4 subordinate model accepts AR, AW and W with random back-pressure, answers each
// transaction after a random latency, out of order across IDs (optionally interleaving R beats of
// different IDs), from a memory model, with SLVERR, DECERR and RUSER poison by address, and a
// class of late transactions for the response timeout. Checks:
//   AXI protocol: valid held and payload stable until ready, R and B ready constantly 1, WRAP
//   refills (len 3, size 3, address aligned to 8), singles (len 0, INCR, request size and
//   address), W beat per AW in order with data and strobes, ID {src, hart, epoch, tag}, no ID
//   outstanding twice, at most Cfg.axi_outstanding transactions and busy slots;
//   address extension and AxCACHE/AxPROT from the segment table, the segment-table registers;
//   compute access to a closed segment completed locally with error and no AXI transaction;
//   every completion routed to its source with the beat data, error and poison of the AXI
//   response, burst beats in AXI order with last; response timeout: completion with error between
//   TIMEOUT and TIMEOUT + 4 cycles, late responses dropped; err_o events (cause, write, source,
//   hart, address), one per transaction, none lost; worst source wait (printed, bounded);
//   latency t+2 to AR/AW and u+2 from R/B with no back-pressure; reset under traffic;
//   timed-out ID table: occupancy modelled from the time-outs and the final late responses, a
//   time-out with the table full raises the fatal event with the ID (cause 5) and holds its
//   slot, XTAB reads (occupancy, full, held slots) and the retire command, requests of other
//   IDs served with held slots, nothing accepted with every slot held, a blocked request
//   accepted after the retire;
//   in the random phases also write-back bursts of the D-cache source (Cfg.wb_dcache: AW INCR,
//   len 3, size 3, line-aligned; four W beats with their data, strobes and WUSER poison, WLAST on
//   the fourth; no other source accepted from the first beat to the fourth; one acknowledge;
//   denied bursts without AXI traffic) and exclusive pairs of the uncached source
//   (Cfg.axi_exclusive: AxLOCK, AxCACHE 0b0010 or device 0b0000, EXOKAY or OKAY of the R beat
//   and the B delivered in exokay, exokay 0 for every other completion).
`include "idscp_tb_cfg.svh"

module tb_axim;

  import idscp_pkg::*;
  import idscp_axi_pkg::*;

  localparam idscp_cfg_pkg::cfg_t Cfg = `IDSCP_TB_CFG;
  localparam int NS = NumMemSrcs;
  localparam int unsigned MaxCycles = 600_000;
  // Address classes of the subordinate model: internal address bits [27:24].
  localparam logic [3:0] C_SLVERR = 4'h1;
  localparam logic [3:0] C_DECERR = 4'h2;
  localparam logic [3:0] C_POISON = 4'h3;
  localparam logic [3:0] C_LATE = 4'h4;
  localparam logic [3:0] C_SILENT = 4'h5;  // held until released (directed time-out phase)
  // Completions of timed-out requests arrive within this many cycles after TIMEOUT (one slot
  // expires per cycle, then the delivery pick serves one beat per cycle); late responses of the
  // random classes come later than that, so they are always late.
  localparam int unsigned TmoSlack = 40;
  localparam int unsigned LateMin = 50;
  localparam int unsigned Never = 32'hFFFF_FFFF;

  logic clk;
  logic rst_n;
  int unsigned cycle;

  logic [NS-1:0] req_valid;
  logic [NS-1:0] req_ready;
  mem_req_t [NS-1:0] req;
  logic [NS-1:0] rsp_valid;
  mem_rsp_t [NS-1:0] rsp;
  logic rb_valid;
  logic rb_ready;
  rb_req_t rb_req;
  logic rb_rsp_valid;
  rb_rsp_t rb_rsp;
  seg_attr_t [NumSegments-1:0] seg_attr;
  logic aw_valid;
  logic aw_ready;
  axim_ax_t aw;
  logic w_valid;
  logic w_ready;
  axim_w_t w;
  logic b_valid;
  logic b_ready;
  axim_b_t b;
  logic ar_valid;
  logic ar_ready;
  axim_ax_t ar;
  logic r_valid;
  logic r_ready;
  axim_r_t r;
  err_event_t err;

  idscp_axim_top #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .req_valid_i   (req_valid),
      .req_ready_o   (req_ready),
      .req_i         (req),
      .rsp_valid_o   (rsp_valid),
      .rsp_o         (rsp),
      .rb_req_valid_i(rb_valid),
      .rb_req_ready_o(rb_ready),
      .rb_req_i      (rb_req),
      .rb_rsp_valid_o(rb_rsp_valid),
      .rb_rsp_o      (rb_rsp),
      .seg_attr_o    (seg_attr),
      .m_aw_valid_o  (aw_valid),
      .m_aw_ready_i  (aw_ready),
      .m_aw_o        (aw),
      .m_w_valid_o   (w_valid),
      .m_w_ready_i   (w_ready),
      .m_w_o         (w),
      .m_b_valid_i   (b_valid),
      .m_b_ready_o   (b_ready),
      .m_b_i         (b),
      .m_ar_valid_o  (ar_valid),
      .m_ar_ready_i  (ar_ready),
      .m_ar_o        (ar),
      .m_r_valid_i   (r_valid),
      .m_r_ready_o   (r_ready),
      .m_r_i         (r),
      .err_o         (err)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  function automatic void fail(input string msg);
    $display("TEST FAILED: %s (cycle %0d)", msg, cycle);
    $fatal(1, "tb_axim: %s", msg);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) fail("watchdog: cycle limit reached");
  end

  // ---------------------------------------------------------------------------------------------
  // Request records
  // ---------------------------------------------------------------------------------------------
  typedef struct {
    mem_req_t q;
    logic [AxiMIdW-1:0] id;
    int unsigned acc;  // acceptance cycle
    bit denied;  // completed locally (closed segment)
    bit on_axi;  // AR or AW seen
    bit axi_done;  // final AXI response arrived (or no AXI transaction)
    int unsigned axi_done_t;
    bit completed;  // completion delivered to the source
    int unsigned done_t;
    int unsigned nbeats;  // AXI beats
    int unsigned sent;  // R beats received by the DUT
    dword_t bdata[4];
    logic bres_err[4];
    logic bres_poi[4];
    int unsigned barr[4];  // arrival cycle of each R beat
    int unsigned delivered;  // beats delivered to the source
    bit timed_out;  // expected to time out
    bit w_seen;
    bit aw_seen;
    seg_attr_t sa;  // segment attribute at acceptance
    bit in_tab;  // timed out, ID in the timed-out ID table
    bit held;  // timed out with the table full: the slot stays busy (held slot)
    int unsigned nw;  // W beats of the write: 4 for a write-back burst, else 1
    int unsigned wacc;  // W beats accepted on the memory port
    int unsigned wcnt;  // W beats handshaken on AXI
    dword_t wd[4];  // data, strobes and poison of each W beat
    logic [7:0] ws[4];
    logic wu[4];
    bit xok;  // exclusive access: the subordinate model answers EXOKAY
    bit b_exo;  // the B carried EXOKAY
    logic bres_exo[4];  // the R beat carried EXOKAY
  } rec_t;

  rec_t recs[int];  // by record number
  int unsigned nrec;
  int by_id[int];  // ID -> record on the AXI bus (until the final response)
  int unsigned w_order[$];  // records whose AW was presented, for the W order check
  int unsigned aw_hs_q[$];  // records with AW handshaken, waiting for their W
  int unsigned w_hs_q[$];  // records whose W beat was handshaken before AW

  // Subordinate model.
  typedef struct {
    int rec;
    int unsigned due;  // cycle from which the next beat may go
    int unsigned next;  // next beat index
  } pend_t;
  pend_t rq[$];  // read transactions in flight at the subordinate
  pend_t bq[$];  // write transactions whose AW and W arrived
  dword_t xmem[longint];
  bit interleave;
  int unsigned lat_max;
  int unsigned rate_ar_rdy;
  int unsigned rate_aw_rdy;
  int unsigned rate_w_rdy;
  int unsigned r_gap;  // percent of cycles without an R beat offer
  int unsigned timeout;
  bit r_cur_v;
  int r_cur;  // record of the R beat driven this cycle
  bit b_cur_v;
  int b_cur;

  // Sources.
  bit have[NS];
  mem_req_t cur[NS];
  int unsigned rate[NS];
  int unsigned wait_c[NS];
  int unsigned max_wait[NS];
  int unsigned n_acc[NS];
  bit open_only;  // requests only to segments the source may use
  bit lat_mode;  // directed latency checks
  logic [3:0] use_seg[$];  // segments used by the random requests
  logic [AxiMIdW-1:0] avoid_id[$];  // IDs the random requests do not use
  bit silent_release;  // the subordinate model answers the held (silent) transactions
  bit tmo_exact;  // one time-out at a time: first completion beat exactly TIMEOUT + 3
  int unsigned n_err_dir[4];  // directed error responses: read SLVERR, read DECERR, write ...

  // Write-back bursts (Cfg.wb_dcache, D-cache source) and exclusive pairs (Cfg.axi_exclusive,
  // uncached source) in the random phases.
  bit mix_kinds;
  int wb_rec;  // record of the open write-back burst (-1: none)
  bit wb_den;  // its first beat was denied
  int unsigned wb_left;  // its beats not yet accepted
  int unsigned wb_gap;  // cycles without the next beat of the open burst
  int x_state;  // uncached source: 0 free, 1 exclusive read outstanding, 2 its write is due
  int x_rec;
  mem_req_t x_q;
  int unsigned n_wb;
  int unsigned n_wb_den;
  int unsigned n_xrd;
  int unsigned n_xwr;
  int unsigned n_exo;

  // Segment table model.
  logic [31:0] seg_reg[NumSegments];
  logic [31:0] tmo_reg;
  bit rb_have;
  rb_req_t rb_cur;
  bit exp_rb_v;
  rb_rsp_t exp_rb;
  rb_rsp_t rb_last;
  bit exp_rb_chk;

  // Expected error events (multiset).
  err_event_t exp_ev[$];
  int unsigned n_ev;
  int unsigned n_tmo;
  int unsigned n_den;
  int unsigned n_beats;
  int unsigned n_late_drop;
  int unsigned max_out;
  // Timed-out ID table (model): entries in use, held slots, the last cycle either changed, the
  // cycle in which a retire command takes effect, fatal (table full) events expected.
  int unsigned tab_n;
  int unsigned held_n;
  int unsigned tab_chg;
  int unsigned retire_at;
  int unsigned n_fatal;
  int unsigned n_ambig;
  bit xtab_chk;  // XTAB reads compared exactly (directed phases, table state settled)
  bit no_late;  // random requests without the late class (the table holds only directed IDs)
  // Alternative of an expected event (the other cause when the table is at the edge of full).
  bit exp_alt_v[$];
  err_event_t exp_alt[$];

  // Previous-cycle state for the stability checks.
  bit aw_p;
  axim_ax_t aw_pp;
  bit w_p;
  axim_w_t w_pp;
  bit ar_p;
  axim_ax_t ar_pp;

  function automatic seg_attr_t attr_of(input logic [31:0] v);
    seg_attr_t a;
    a.axi_base = v[11:0];
    a.cacheable = v[16];
    a.device = v[17];
    a.cmp_enable = v[18];
    a.excl = Cfg.axi_exclusive && v[19];
    a.wb = Cfg.wb_dcache && v[20];
    return a;
  endfunction

  function automatic bit is_cmp(input mem_src_e s);
    return (s == MEM_SRC_IC) || (s == MEM_SRC_DC) || (s == MEM_SRC_SB) || (s == MEM_SRC_UNC);
  endfunction

  function automatic logic [AxiMIdW-1:0] id_of(input mem_req_t q);
    return {q.src, q.hart, q.epoch, q.tag};
  endfunction

  function automatic dword_t mem_rd(input logic [39:0] a);
    longint k;
    k = longint'(a >> 3);
    return xmem.exists(k) ? xmem[k] : {a[39:8], 8'hA5, ~a[31:0]};
  endfunction

  function automatic logic [3:0] cls(input logic [31:0] a);
    return a[27:24];
  endfunction

  function automatic logic [3:0] cache_of(input seg_attr_t s);
    if (s.device) return AXI_CACHE_DEVICE;
    if (s.cacheable) return AXI_CACHE_NORMAL;
    return AXI_CACHE_NORMAL_NC;
  endfunction

  // Event of the chapter: cause 5 (time-out with the table full) is fatal and carries the whole
  // ID (hart field, syndrome [10:4] = epoch, tag, source).
  function automatic err_event_t mk_ev(input mem_req_t q, input int cause);
    err_event_t e;
    e = '0;
    e.valid = 1;
    e.src = ERR_SRC_AXI;
    e.sev = (cause == 5) ? SEV_FATAL : SEV_UNCORRECTED;
    e.hart = q.hart;
    e.addr = q.addr;
    e.syndrome = {9'h0, 3'(q.src), q.write, 3'(cause)};
    if (cause == 5) e.syndrome[10:7] = {2'(q.epoch), 2'(q.tag)};
    return e;
  endfunction

  function automatic void expect_ev(input err_event_t e, input bit alt_v, input err_event_t alt);
    exp_ev.push_back(e);
    exp_alt_v.push_back(alt_v);
    exp_alt.push_back(alt);
  endfunction

  function automatic void expect1(input err_event_t e);
    expect_ev(e, 1'b0, e);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Request generation
  // ---------------------------------------------------------------------------------------------
  function automatic mem_req_t gen(input int s);
    mem_req_t q;
    logic [3:0] sg;
    int k;
    q = '0;
    q.src = mem_src_e'(s);
    q.hart = ((s == MEM_SRC_CC_I) || (s == MEM_SRC_CC_D)) ? '0 : hart_id_t'($urandom_range(1, 7));
    q.epoch = epoch_t'($urandom);
    q.tag = 2'($urandom);
    q.privileged = $urandom % 2;
    q.instr = $urandom % 2;
    q.wdata = {$urandom, $urandom};
    q.wstrb = 8'($urandom);
    do begin
      sg = use_seg[$urandom%use_seg.size()];
    end while (open_only && is_cmp(
        mem_src_e'(s)
    ) && !attr_of(
        seg_reg[sg]
    ).cmp_enable);
    k = $urandom % 100;
    q.addr = {sg, 4'h0, 24'($urandom)};
    if (k < 8) q.addr[27:24] = C_SLVERR;
    else if (k < 14) q.addr[27:24] = C_DECERR;
    else if (k < 20) q.addr[27:24] = C_POISON;
    else if ((k < 24) && !no_late && (timeout != 0) && (timeout < 2000)) q.addr[27:24] = C_LATE;
    case (s)
      MEM_SRC_IC, MEM_SRC_DC: begin
        q.write = 0;
        q.burst = ($urandom % 4) != 0;
        q.size  = q.burst ? 2'd3 : 2'($urandom);
      end
      MEM_SRC_SB: begin
        q.write = 1;
        q.size  = 2'($urandom);
      end
      MEM_SRC_UNC, MEM_SRC_CC_I: begin
        q.write = 0;
        q.size  = 2'($urandom);
      end
      default: begin
        q.write = $urandom % 2;
        q.size  = 2'($urandom);
        q.burst = !q.write && (($urandom % 5) == 0);
        if (q.burst) q.size = 2'd3;
      end
    endcase
    if (!q.burst) q.addr = q.addr & ~((32'h1 << q.size) - 1);
    // The first beat of a write-back burst (the later beats follow it, AXI chapter, Write-back
    // bursts), and the read of an exclusive pair (one aligned word, AXI chapter, Exclusive
    // accesses).
    if (mix_kinds && Cfg.wb_dcache && (s == int'(MEM_SRC_DC)) && (($urandom % 100) < 15)) begin
      q.write = 1;
      q.burst = 1;
      q.size  = 2'd3;
      q.wstrb = (($urandom % 5) == 0) ? 8'h00 : 8'($urandom);
      q.wuser = ($urandom % 6) == 0;
    end
    if (mix_kinds && Cfg.axi_exclusive && (s == int'(MEM_SRC_UNC)) && (($urandom % 100) < 25)) begin
      q.excl = 1;
      q.write = 0;
      q.burst = 0;
      q.size = 2'd2;
      q.addr[1:0] = 2'b00;
    end
    while (id_of(
        q
    ) inside {avoid_id}) begin
      q.tag   = 2'($urandom);
      q.epoch = epoch_t'($urandom);
    end
    return q;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Register block model
  // ---------------------------------------------------------------------------------------------
  function automatic void reg_reset();
    for (int i = 0; i < NumSegments; i++) seg_reg[i] = 32'(i) | (32'h1 << 17);
    tmo_reg = 32'h0000_1000;
    timeout = tmo_reg;
  endfunction

  function automatic void reg_access(input rb_req_t q, output rb_rsp_t e, output bit chk);
    logic [11:0] o;
    logic [31:0] v;
    o   = q.addr[11:0];
    e   = '0;
    chk = !q.write;
    if (o < 12'h040) begin
      v = seg_reg[o[5:2]];
      if (q.write) begin
        for (int i = 0; i < 4; i++) if (q.strb[i]) v[8*i+:8] = q.wdata[8*i+:8];
        // Bit 19 (exclusive-capable) exists only with AXI exclusives, bit 20 (write-back) only
        // with the write-back D-cache.
        seg_reg[o[5:2]] = v & (32'h0007_0FFF | (Cfg.axi_exclusive ? 32'h0008_0000 : 32'h0) |
                               (Cfg.wb_dcache ? 32'h0010_0000 : 32'h0));
      end
      e.rdata = seg_reg[o[5:2]];
    end else if (o == 12'h104) begin
      // XTAB: occupancy, full, held slots; a write of bit 0 with strobe 0 retires the table at
      // the edge that ends the next cycle.
      e.rdata = q.write ? 32'h0 : {11'h0, 5'(held_n), 7'h0, tab_n >= Cfg.axi_outstanding, 3'h0,
                                   5'(tab_n)};
      chk = !q.write && xtab_chk;
      if (q.write && q.strb[0] && q.wdata[0]) retire_at = cycle + 1;
    end else if (o == 12'h100) begin
      v = tmo_reg;
      if (q.write) begin
        for (int i = 0; i < 4; i++) if (q.strb[i]) v[8*i+:8] = q.wdata[8*i+:8];
        tmo_reg = v & 32'h00FF_FFFF;
        timeout = tmo_reg;
      end
      e.rdata = tmo_reg;
    end else begin
      e.error = 1;
      e.rdata = 0;
      chk = 1;
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Cycle engine
  // ---------------------------------------------------------------------------------------------
  event step_done;
  bit   engine_pause;
  bit   verbose = $test$plusargs("verbose");

  function automatic int find_rec(input int s, input mem_rsp_t o);
    foreach (recs[i]) begin
      if (recs.exists(
              i
          ) && !recs[i].completed && (recs[i].q.src == s) && (recs[i].q.hart == o.hart) &&
              (recs[i].q.epoch == o.epoch) && (recs[i].q.tag == o.tag) &&
              (recs[i].q.write == o.write))
        return i;
    end
    return -1;
  endfunction

  function automatic bit rec_free(input int i, input int unsigned t);
    return recs[i].completed && recs[i].axi_done && (recs[i].done_t <= t) &&
        (recs[i].axi_done_t <= t);
  endfunction

  task automatic check_ax(input int i, input axim_ax_t x, input bit wr);
    rec_t c;
    logic [39:0] ea;
    bit wb;
    bit xl;
    logic [3:0] xc;
    c  = recs[i];
    wb = c.q.write && c.q.burst;
    xl = Cfg.axi_exclusive && c.q.excl;
    ea = {c.sa.axi_base, c.q.addr[27:0]};
    if (c.q.burst) ea[2:0] = 3'b000;
    if (wb) ea[4:0] = 5'b00000;
    // An exclusive access is never cacheable or bufferable; device wins.
    xc = (xl && !c.sa.device) ? AXI_CACHE_NORMAL_NC_NB : cache_of(c.sa);
    if ((x.addr != ea) || (x.len != (c.q.burst ? 8'd3 : 8'd0)) ||
        (x.size != (c.q.burst ? 3'd3 : 3'(c.q.size))) ||
        (x.burst != ((c.q.burst && !wb) ? AXI_BURST_WRAP : AXI_BURST_INCR)) || (x.lock != xl) ||
        (x.qos != 0) || (x.cache != xc) || (x.prot != {c.q.instr, 1'b0, c.q.privileged}))
      fail($sformatf("%s %p for request %p (segment %p)", wr ? "AW" : "AR", x, c.q, c.sa));
  endtask

  // The final late response of a timed-out transaction arrived: its table entry or held slot
  // frees.
  function automatic void late_done(input int i);
    if (recs[i].in_tab) begin
      recs[i].in_tab = 0;
      tab_n--;
      tab_chg = cycle;
    end
    if (recs[i].held) begin
      recs[i].held = 0;
      held_n--;
      tab_chg = cycle;
    end
  endfunction

  // The trace source exists only with the trace unit (Cfg.trace); without it the manager takes
  // nothing from that port, and the bench drives no request there.
  function automatic bit src_present(int s);
    return (s != int'(MEM_SRC_TRACE)) || Cfg.trace;
  endfunction

  task automatic cycle_body();
    logic [NS-1:0] acc;
    int cands[$];
    // ---- drive sources
    for (int s = 0; s < NS; s++) begin
      // The write of an exclusive pair follows its read's completion (same ID and address, one
      // word); the uncached source presents nothing else while a pair is open.
      if ((s == int'(MEM_SRC_UNC)) && (x_state == 2) && !have[s] && rst_n) begin
        cur[s] = x_q;
        cur[s].write = 1;
        cur[s].wdata = {$urandom, $urandom};
        cur[s].wstrb = 8'h0F << x_q.addr[2:0];
        have[s] = 1;
      end
      if (!have[s] && rst_n && src_present(
              s
          ) && (($urandom % 100) < rate[s]) && !((s == int'(MEM_SRC_UNC)) && (x_state != 0))) begin
        cur[s]  = gen(s);
        have[s] = 1;
      end
      req_valid[s] = have[s];
      // The later beats of a write-back burst may come with gaps.
      if ((s == int'(MEM_SRC_DC)) && (wb_rec >= 0) && (wb_gap != 0)) begin
        req_valid[s] = 0;
        wb_gap--;
      end
      req[s] = have[s] ? cur[s] : mem_req_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
    end
    rb_valid = rb_have;
    rb_req   = rb_cur;
    // ---- release of the held (silent) transactions: answered from now on
    if (silent_release) begin
      for (int k = 0; k < rq.size(); k++) if (rq[k].due == Never) rq[k].due = cycle + 1 + k;
      for (int k = 0; k < bq.size(); k++) if (bq[k].due == Never) bq[k].due = cycle + 1 + k;
    end
    // ---- drive the subordinate: readies, one R beat and one B per cycle
    ar_ready = ($urandom % 100) < rate_ar_rdy;
    aw_ready = ($urandom % 100) < rate_aw_rdy;
    w_ready  = ($urandom % 100) < rate_w_rdy;
    r_cur_v  = 0;
    cands.delete();
    for (int k = 0; k < rq.size(); k++) begin
      if (rq[k].due <= cycle) begin
        cands.push_back(k);
        if (!interleave && (rq[k].next != 0)) begin
          cands.delete();
          cands.push_back(k);
          break;
        end
      end
    end
    r_valid = 0;
    r = axim_r_t'({$urandom, $urandom, $urandom});
    if ((cands.size() != 0) && (($urandom % 100) >= r_gap)) begin
      int k;
      int i;
      logic [39:0] a;
      k = cands[$urandom%cands.size()];
      i = rq[k].rec;
      a = {recs[i].sa.axi_base, recs[i].q.addr[27:0]};
      if (recs[i].q.burst) a = {a[39:5], a[4:3] + 2'(rq[k].next), 3'b000};
      r_valid = 1;
      r.id = recs[i].id;
      r.data = mem_rd(a);
      r.resp = (cls(recs[i].q.addr) == C_SLVERR) ?
          AXI_RESP_SLVERR : (cls(recs[i].q.addr) == C_DECERR) ? AXI_RESP_DECERR : AXI_RESP_OKAY;
      r.user = (cls(recs[i].q.addr) == C_POISON);
      // An exclusive read the monitor takes is answered EXOKAY (none else is).
      if (recs[i].q.excl && Cfg.axi_exclusive && recs[i].xok && (r.resp == AXI_RESP_OKAY))
        r.resp = AXI_RESP_EXOKAY;
      r.last  = (rq[k].next == recs[i].nbeats - 1);
      r_cur_v = 1;
      r_cur   = k;
    end
    b_valid = 0;
    b = axim_b_t'($urandom);
    b_cur_v = 0;
    cands.delete();
    for (int k = 0; k < bq.size(); k++) if (bq[k].due <= cycle) cands.push_back(k);
    if (cands.size() != 0) begin
      int k;
      int i;
      k = cands[$urandom%cands.size()];
      i = bq[k].rec;
      b_valid = 1;
      b.id = recs[i].id;
      b.resp = (cls(recs[i].q.addr) == C_SLVERR) ?
          AXI_RESP_SLVERR : (cls(recs[i].q.addr) == C_DECERR) ? AXI_RESP_DECERR : AXI_RESP_OKAY;
      if (recs[i].q.excl && Cfg.axi_exclusive && recs[i].xok && (b.resp == AXI_RESP_OKAY))
        b.resp = AXI_RESP_EXOKAY;
      b_cur_v = 1;
      b_cur   = k;
    end
    #1;
    if (!r_ready || !b_ready) fail("m_r_ready_o or m_b_ready_o low");
    // ---- register block
    if (exp_rb_v) begin
      if (!rb_rsp_valid) fail("segment table: no response in the cycle after acceptance");
      if ((rb_rsp.error != exp_rb.error) || (exp_rb_chk && (rb_rsp.rdata != exp_rb.rdata)))
        fail($sformatf("segment table response %p, expected %p", rb_rsp, exp_rb));
      rb_last = rb_rsp;
    end else if (rb_rsp_valid) fail("segment table: response without request");
    exp_rb_v = 0;
    for (int i = 0; i < NumSegments; i++) begin
      if (seg_attr[i] != attr_of(seg_reg[i]))
        fail($sformatf("seg_attr_o[%0d] %p, expected %p", i, seg_attr[i], attr_of(seg_reg[i])));
    end
    // ---- stability of the AXI request channels
    if (aw_p && !(aw_valid && (aw == aw_pp))) fail("AW dropped or changed before ready");
    if (w_p && !(w_valid && (w == w_pp))) fail("W dropped or changed before ready");
    if (ar_p && !(ar_valid && (ar == ar_pp))) fail("AR dropped or changed before ready");
    aw_p  = aw_valid && !aw_ready;
    aw_pp = aw;
    w_p   = w_valid && !w_ready;
    w_pp  = w;
    ar_p  = ar_valid && !ar_ready;
    ar_pp = ar;
    // ---- responses to the sources
    for (int s = 0; s < NS; s++) begin
      if (rsp_valid[s]) begin
        int i;
        mem_rsp_t o;
        rec_t c;
        o = rsp[s];
        if (o.src != s) fail($sformatf("source %0d: response with src %0d", s, o.src));
        i = find_rec(s, o);
        if (i < 0) fail($sformatf("source %0d: response %p without a pending request", s, o));
        c = recs[i];
        // The acknowledge of a write-back burst, a local one included (denial, time-out), comes
        // after its fourth beat was accepted, as an AXI B follows the last W beat.
        if (c.q.write && c.q.burst && (wb_rec == i))
          fail($sformatf(
               "source %0d: write-back burst acknowledged after %0d of its 4 beats", s, 4 - wb_left
               ));
        if (c.denied) begin
          if (!o.error || !o.last || o.exokay || (!c.q.write && (!o.poison || (o.rdata != 0))))
            fail($sformatf("source %0d: denied completion %p", s, o));
          c.completed = 1;
        end else if (c.q.write) begin
          // EXOKAY only from a B that carried it, never after a time-out.
          if (o.exokay != (c.b_exo && !c.timed_out && c.axi_done))
            fail($sformatf("source %0d: write ack exokay %0b for %p", s, o.exokay, c.q));
          if (!c.axi_done && !c.timed_out) fail($sformatf("source %0d: write ack before B", s));
          if (!o.last) fail("write acknowledge without last");
          if (c.timed_out) begin
            if (tmo_exact && (cycle != c.acc + timeout + 3))
              fail($sformatf("write time-out completion %0d cycles after acceptance", cycle - c.acc
                   ));
            if (!o.error || (cycle < c.acc + timeout) || (cycle > c.acc + timeout + TmoSlack))
              fail($sformatf(
                   "source %0d: write timeout completion %p at %0d cycles", s, o, cycle - c.acc));
          end else if (o.error != ((cls(c.q.addr) == C_SLVERR) || (cls(c.q.addr) == C_DECERR)))
            fail($sformatf("source %0d: write ack error %0b for %p", s, o.error, c.q));
          if (lat_mode && (cycle < c.axi_done_t + 2))
            fail("write ack earlier than 2 cycles after B");
          c.completed = 1;
        end else begin
          int k;
          k = c.delivered;
          if (k < c.sent) begin
            bit e;
            e = c.bres_err[k];
            if ((o.rdata != c.bdata[k]) || (o.error != e) || (o.poison != (e || c.bres_poi[k])) ||
                (o.last != (k == c.nbeats - 1)) || (o.exokay != c.bres_exo[k]))
              fail($sformatf(
                   "source %0d: beat %0d %p, expected data %h err %0b poison %0b",
                   s,
                   k,
                   o,
                   c.bdata[k],
                   e,
                   e || c.bres_poi[k]
                   ));
            if (lat_mode && (cycle != c.barr[k] + 2)) fail("read beat not 2 cycles after R");
            c.delivered++;
            if (o.last) c.completed = 1;
          end else if (c.timed_out) begin
            // Every beat that did not arrive completes with error; the final one has last.
            if (!o.error || !o.poison || (o.last != (k == c.nbeats - 1)) || (o.rdata != 0) ||
                o.exokay || (cycle < c.acc + timeout) || (cycle > c.acc + timeout + TmoSlack))
              fail($sformatf(
                   "source %0d: read timeout beat %0d %p at %0d cycles", s, k, o, cycle - c.acc));
            if (tmo_exact && (k == c.sent) && (cycle != c.acc + timeout + 3))
              fail($sformatf("read time-out completion %0d cycles after acceptance", cycle - c.acc
                   ));
            c.delivered++;
            if (o.last) c.completed = 1;
          end else begin
            fail($sformatf("source %0d: beat %0d delivered before its R beat arrived", s, k));
          end
        end
        if (c.completed) c.done_t = cycle;
        // The read of an exclusive pair completed: its write is due (or the pair is dropped).
        if (c.completed && (x_state == 1) && (i == x_rec))
          x_state = (c.q.excl && (($urandom % 4) != 0)) ? 2 : 0;
        recs[i] = c;
      end
    end
    // ---- error events
    if (err.valid) begin
      int f;
      f = -1;
      for (int k = 0; k < exp_ev.size(); k++) begin
        if ((f < 0) && ((exp_ev[k] == err) || (exp_alt_v[k] && (exp_alt[k] == err)))) f = k;
      end
      if (f < 0) fail($sformatf("unexpected err_o %p", err));
      exp_ev.delete(f);
      exp_alt_v.delete(f);
      exp_alt.delete(f);
      if (err.sev == SEV_FATAL) n_fatal++;
      n_ev++;
    end
    // ---- source acceptance
    acc = req_valid & req_ready;
    // From the first beat of a write-back burst to its fourth only the D-cache is accepted.
    if ((wb_rec >= 0) && ((acc & ~(NS'(1) << MEM_SRC_DC)) != '0))
      fail($sformatf("request of another source accepted inside a write-back burst (%b)", acc));
    for (int s = 0; s < NS; s++) begin
      if (acc[s] && (s == int'(MEM_SRC_DC)) && (wb_rec >= 0)) begin
        // A later beat of the open write-back burst: no slot, no completion of its own. The
        // beats of a denied burst are dropped (its record may be gone already).
        if (!wb_den) begin
          rec_t c;
          c = recs[wb_rec];
          c.wd[c.wacc] = cur[s].wdata;
          c.ws[c.wacc] = cur[s].wstrb;
          c.wu[c.wacc] = cur[s].wuser;
          c.wacc++;
          recs[wb_rec] = c;
        end
        have[s]   = 0;
        wait_c[s] = 0;
        wb_left--;
        if (wb_left == 0) wb_rec = -1;
        else begin
          cur[s].wdata = {$urandom, $urandom};
          cur[s].wstrb = (($urandom % 5) == 0) ? 8'h00 : 8'($urandom);
          cur[s].wuser = ($urandom % 6) == 0;
          have[s] = 1;
          wb_gap = $urandom % 3;
        end
      end else if (acc[s]) begin
        rec_t c;
        int   busy;
        c.q = cur[s];
        c.id = id_of(cur[s]);
        c.acc = cycle;
        c.sa = attr_of(seg_reg[cur[s].addr[31:28]]);
        c.denied = is_cmp(mem_src_e'(s)) && !c.sa.cmp_enable;
        c.on_axi = 0;
        c.axi_done = c.denied;
        c.axi_done_t = cycle;
        c.completed = 0;
        c.done_t = 0;
        c.nbeats = c.q.write ? 1 : (c.q.burst ? 4 : 1);
        c.sent = 0;
        c.delivered = 0;
        c.timed_out = 0;
        c.w_seen = 0;
        c.aw_seen = 0;
        c.in_tab = 0;
        c.held = 0;
        c.nw = (c.q.write && c.q.burst) ? 4 : 1;
        c.wacc = 1;
        c.wcnt = 0;
        c.wd[0] = c.q.wdata;
        c.ws[0] = c.q.wstrb;
        c.wu[0] = c.q.wuser;
        c.xok = ($urandom % 100) < 70;
        c.b_exo = 0;
        c.bres_exo = '{default: 0};
        busy = 0;
        foreach (recs[i]) begin
          if (recs.exists(i)) begin
            if (rec_free(i, cycle)) recs.delete(i);
            else begin
              // A timed-out request frees its slot with its completion; its ID stays blocked
              // until the late response arrives.
              if (!(recs[i].completed && recs[i].timed_out) || recs[i].held) busy++;
              if (recs[i].id == c.id)
                fail($sformatf("source %0d: request accepted while ID %h busy", s, c.id));
            end
          end
        end
        if (busy + 1 > Cfg.axi_outstanding)
          fail($sformatf("request accepted with %0d slots busy", busy));
        if (c.denied) begin
          expect1(mk_ev(c.q, 4));
          n_den++;
        end
        recs[nrec] = c;
        have[s] = 0;
        wait_c[s] = 0;
        n_acc[s]++;
        if (c.q.write && c.q.burst) begin
          // The first beat of a write-back burst: the next beat follows on the same port.
          wb_rec = nrec;
          wb_den = c.denied;
          wb_left = 3;
          cur[s].wdata = {$urandom, $urandom};
          cur[s].wstrb = (($urandom % 5) == 0) ? 8'h00 : 8'($urandom);
          cur[s].wuser = ($urandom % 6) == 0;
          have[s] = 1;
          wb_gap = $urandom % 3;
          n_wb++;
          if (c.denied) n_wb_den++;
        end
        if (c.q.excl) begin
          if (c.q.write) begin
            x_state = 0;
            n_xwr++;
          end else begin
            x_state = c.denied ? 0 : 1;
            x_rec = nrec;
            x_q = c.q;
            n_xrd++;
          end
        end
        nrec++;
      end else if (have[s]) begin
        wait_c[s]++;
        if (wait_c[s] > max_wait[s]) max_wait[s] = wait_c[s];
      end
    end
    // ---- AXI request channels
    if (ar_valid && ar_ready) begin
      int i;
      i = -1;
      foreach (recs[k]) begin
        if (recs.exists(
                k
            ) && !recs[k].on_axi && !recs[k].denied && !recs[k].q.write && (recs[k].id == ar.id))
          i = k;
      end
      if (i < 0) fail($sformatf("AR %p matches no accepted read", ar));
      if (by_id.exists(int'(ar.id))) fail("AR with an ID outstanding on the bus");
      check_ax(i, ar, 0);
      if (lat_mode && (cycle != recs[i].acc + 2)) fail("AR not 2 cycles after acceptance");
      recs[i].on_axi = 1;
      by_id[int'(ar.id)] = i;
      begin
        pend_t p;
        p.rec  = i;
        p.next = 0;
        p.due  = cycle + $urandom_range(1, lat_max);
        if (cls(recs[i].q.addr) == C_LATE) begin
          recs[i].timed_out = 1;
          if (($urandom % 2) == 0) p.due = recs[i].acc + timeout + $urandom_range(LateMin, 200);
        end
        if (cls(recs[i].q.addr) == C_SILENT) begin
          recs[i].timed_out = 1;
          p.due = Never;
        end
        rq.push_back(p);
      end
    end
    if (aw_valid && aw_ready) begin
      int i;
      i = -1;
      foreach (recs[k]) begin
        if (recs.exists(
                k
            ) && !recs[k].aw_seen && !recs[k].denied && recs[k].q.write && (recs[k].id == aw.id))
          i = k;
      end
      if (i < 0) fail($sformatf("AW %p matches no accepted write", aw));
      if (by_id.exists(int'(aw.id))) fail("AW with an ID outstanding on the bus");
      check_ax(i, aw, 1);
      if (lat_mode && (cycle != recs[i].acc + 2)) fail("AW not 2 cycles after acceptance");
      recs[i].aw_seen = 1;
      recs[i].on_axi  = 1;
      if ((cls(recs[i].q.addr) == C_LATE) || (cls(recs[i].q.addr) == C_SILENT))
        recs[i].timed_out = 1;
      by_id[int'(aw.id)] = i;
      aw_hs_q.push_back(i);
    end
    if (w_valid && w_ready) begin
      // W beats follow the AW order of the requests (the order their AW entered the channel).
      int i;
      i = -1;
      foreach (recs[k]) begin
        if ((i < 0) && recs.exists(k) && recs[k].q.write && !recs[k].denied && !recs[k].w_seen)
          i = k;
      end
      if (i < 0) fail("W beat without a write");
      begin
        int   j;
        logic xu;
        j  = recs[i].wcnt;
        // WUSER is the beat's poison with the write-back D-cache, else 0.
        xu = Cfg.wb_dcache && recs[i].wu[j];
        if (j >= recs[i].wacc) fail("W beat before its request was accepted");
        if ((w.data != recs[i].wd[j]) || (w.strb != recs[i].ws[j]) ||
            (w.last != (j == recs[i].nw - 1)) || (w.user != xu))
          fail($sformatf(
               "W %p, expected beat %0d of %0d: data %h strb %h user %0b",
               w,
               j,
               recs[i].nw,
               recs[i].wd[j],
               recs[i].ws[j],
               xu
               ));
        recs[i].wcnt++;
        if (recs[i].wcnt == recs[i].nw) recs[i].w_seen = 1;
      end
    end
    // Writes with AW and W both received go to the B scheduler.
    for (int k = 0; k < aw_hs_q.size(); k++) begin
      int i;
      i = aw_hs_q[k];
      if (recs[i].w_seen) begin
        pend_t p;
        logic [39:0] a;
        p.rec  = i;
        p.next = 0;
        p.due  = cycle + $urandom_range(1, lat_max);
        if (recs[i].timed_out) p.due = recs[i].acc + timeout + $urandom_range(LateMin, 200);
        if (cls(recs[i].q.addr) == C_SILENT) p.due = Never;
        a = {recs[i].sa.axi_base, recs[i].q.addr[27:0]};
        // A failed exclusive write changes nothing.
        if (!(recs[i].q.excl && Cfg.axi_exclusive && !recs[i].xok)) begin
          for (int k2 = 0; k2 < recs[i].nw; k2++) begin
            dword_t v;
            logic [39:0] ba;
            ba = (recs[i].nw > 1) ? {a[39:5], 2'(k2), 3'b000} : a;
            v  = mem_rd(ba);
            for (int j = 0; j < 8; j++) if (recs[i].ws[k2][j]) v[8*j+:8] = recs[i].wd[k2][8*j+:8];
            xmem[longint'(ba>>3)] = v;
          end
        end
        bq.push_back(p);
        aw_hs_q.delete(k);
        break;
      end
    end
    // ---- AXI responses (consumed: ready is constantly 1)
    if (r_cur_v) begin
      int i;
      int k;
      k = r_cur;
      i = rq[k].rec;
      recs[i].bdata[rq[k].next] = r.data;
      recs[i].bres_err[rq[k].next] = (r.resp == AXI_RESP_SLVERR) || (r.resp == AXI_RESP_DECERR);
      recs[i].bres_poi[rq[k].next] = r.user;
      recs[i].bres_exo[rq[k].next] = (r.resp == AXI_RESP_EXOKAY);
      if (r.resp == AXI_RESP_EXOKAY) n_exo++;
      recs[i].barr[rq[k].next] = cycle;
      if (!recs[i].timed_out || !recs[i].completed) recs[i].sent++;
      if (recs[i].timed_out && (rq[k].due > recs[i].acc + timeout)) n_late_drop++;
      if (recs[i].timed_out && recs[i].completed) begin
        // A late beat after the timeout completion: must be dropped (checked by find_rec).
      end
      if ((rq[k].next == 0) && recs[i].bres_err[0] && !recs[i].timed_out)
        expect1(mk_ev(recs[i].q, (r.resp == AXI_RESP_SLVERR) ? 1 : 2));
      rq[k].next++;
      // Timed-out transactions send their first beats early, the rest late.
      if (recs[i].timed_out && (rq[k].next == 1) && (rq[k].due < recs[i].acc + timeout))
        rq[k].due = recs[i].acc + timeout + $urandom_range(LateMin, 200);
      if (rq[k].next == recs[i].nbeats) begin
        recs[i].axi_done   = 1;
        recs[i].axi_done_t = cycle;
        late_done(i);
        by_id.delete(int'(recs[i].id));
        rq.delete(k);
      end
      n_beats++;
    end
    if (b_cur_v) begin
      int i;
      i = bq[b_cur].rec;
      recs[i].b_exo = (b.resp == AXI_RESP_EXOKAY);
      if (b.resp == AXI_RESP_EXOKAY) n_exo++;
      recs[i].axi_done   = 1;
      recs[i].axi_done_t = cycle;
      late_done(i);
      if (!recs[i].timed_out && ((b.resp == AXI_RESP_SLVERR) || (b.resp == AXI_RESP_DECERR)))
        expect1(mk_ev(recs[i].q, (b.resp == AXI_RESP_SLVERR) ? 1 : 2));
      by_id.delete(int'(recs[i].id));
      bq.delete(b_cur);
    end
    // Retire command: every entry and held slot is released before the time-outs of the cycle.
    if (cycle == retire_at) begin
      foreach (recs[i]) begin
        if (recs.exists(i) && (recs[i].in_tab || recs[i].held)) begin
          recs[i].in_tab = 0;
          recs[i].held = 0;
          // The SoC has reset the path: the subordinate model forgets the transaction.
          recs[i].axi_done = 1;
          recs[i].axi_done_t = cycle;
          by_id.delete(int'(recs[i].id));
          for (int k = rq.size() - 1; k >= 0; k--) if (rq[k].rec == i) rq.delete(k);
          for (int k = bq.size() - 1; k >= 0; k--) if (bq[k].rec == i) bq.delete(k);
          for (int k = aw_hs_q.size() - 1; k >= 0; k--) if (aw_hs_q[k] == i) aw_hs_q.delete(k);
        end
      end
      tab_n = 0;
      held_n = 0;
      tab_chg = cycle;
      retire_at = Never;
    end
    // Timeouts: the completion and the event are due once the count reaches TIMEOUT. A time-out
    // that finds the table full holds its slot and raises the fatal event (cause 5); near the
    // edge of full (7 or 8 entries, or a change in the last cycles) either outcome is accepted.
    foreach (recs[i]) begin
      if (recs.exists(
              i
          ) && recs[i].timed_out && !recs[i].completed && (cycle == recs[i].acc + timeout)) begin
        bit ambig;
        ambig = (tab_n + 1 >= Cfg.axi_outstanding) && (!xtab_chk || (cycle < tab_chg + 4));
        if (ambig) n_ambig++;
        if (tab_n < Cfg.axi_outstanding) begin
          recs[i].in_tab = 1;
          tab_n++;
          expect_ev(mk_ev(recs[i].q, 3), ambig, mk_ev(recs[i].q, 5));
        end else begin
          recs[i].held = 1;
          held_n++;
          expect_ev(mk_ev(recs[i].q, 5), ambig, mk_ev(recs[i].q, 3));
        end
        tab_chg = cycle;
        n_tmo++;
      end
      if (recs.exists(
              i
          ) && !recs[i].completed && (cycle > recs[i].acc + 2 * timeout + 400) && (timeout != 0))
        fail($sformatf("request %p never completed", recs[i].q));
    end
    // Retire free records.
    begin
      int fr[$];
      foreach (recs[i]) if (rec_free(i, cycle)) fr.push_back(i);
      foreach (fr[j]) recs.delete(fr[j]);
    end
    // Outstanding on the bus.
    // Slots plus the timed-out ID table (one entry per slot).
    if (by_id.size() > 2 * Cfg.axi_outstanding) fail("more transactions outstanding than allowed");
    if (by_id.size() > max_out) max_out = by_id.size();
    // Register access: accepted now, answered next cycle.
    if (rb_have) begin
      if (!rb_ready) fail("rb_req_ready_o low");
      reg_access(rb_cur, exp_rb, exp_rb_chk);
      if (verbose) $display("%0d: rb %p -> expected %p", cycle, rb_cur, exp_rb);
      exp_rb_v = 1;
      rb_have  = 0;
    end
  endtask

  initial begin : engine
    forever begin
      @(negedge clk);
      if (!engine_pause) cycle_body();
      ->step_done;
    end
  end

  task automatic step();
    @(step_done);
  endtask

  function automatic bit quiet();
    for (int s = 0; s < NS; s++) if (have[s]) return 0;
    foreach (recs[i]) begin
      if (recs.exists(i) && !(recs[i].completed && recs[i].axi_done)) return 0;
    end
    return !rb_have && !exp_rb_v && (exp_ev.size() == 0) && (wb_rec < 0) && (x_state == 0);
  endfunction

  task automatic drain();
    int unsigned n;
    n = 0;
    for (int s = 0; s < NS; s++) rate[s] = 0;
    while (!quiet()) begin
      step();
      n++;
      if (n > 20000) fail($sformatf("drain: not completed (%0d events pending)", exp_ev.size()));
    end
    step();
  endtask

  task automatic rb_do(input logic [11:0] off, input bit wr, input logic [3:0] strb,
                       input logic [31:0] data);
    rb_cur = '0;
    rb_cur.master = RB_MST_CC;
    rb_cur.addr = idscp_regmap_pkg::SegmentBase + 32'(off);
    rb_cur.write = wr;
    rb_cur.strb = strb;
    rb_cur.wdata = data;
    rb_have = 1;
    step();
    step();
  endtask

  // Random segment table: mapping, cacheable, device and compute enable per segment.
  task automatic program_segments();
    for (int i = 0; i < NumSegments; i++) begin
      logic [31:0] v;
      v = {13'h0, 3'($urandom), 4'h0, 12'($urandom)};
      if (i < 2) v[18] = 1;
      rb_do(12'(4 * i), 1, ((i >= 2) && ($urandom % 4 == 0)) ? 4'($urandom) : 4'hF,
            v | 32'hFFF8_F000);
    end
    for (int i = 0; i < NumSegments; i++) rb_do(12'(4 * i), 0, 4'hF, 0);
  endtask

  task automatic set_rates(input int unsigned src, input int unsigned rdy, input int unsigned gap,
                           input int unsigned lat);
    for (int s = 0; s < NS; s++) rate[s] = src;
    rate_ar_rdy = rdy;
    rate_aw_rdy = rdy;
    rate_w_rdy = rdy;
    r_gap = gap;
    lat_max = lat;
  endtask

  task automatic do_reset();
    #2;
    engine_pause = 1;
    rst_n = 0;
    for (int s = 0; s < NS; s++) have[s] = 0;
    recs.delete();
    nrec = 0;
    by_id.delete();
    aw_hs_q.delete();
    rq.delete();
    bq.delete();
    exp_ev.delete();
    exp_alt_v.delete();
    exp_alt.delete();
    tab_n = 0;
    held_n = 0;
    retire_at = Never;
    wb_rec = -1;
    wb_gap = 0;
    x_state = 0;
    rb_have = 0;
    exp_rb_v = 0;
    aw_p = 0;
    w_p = 0;
    ar_p = 0;
    reg_reset();
    req_valid = '0;
    r_valid   = 0;
    b_valid   = 0;
    repeat (3) begin
      @(negedge clk);
      #1;
      if ((rsp_valid != 0) || aw_valid || w_valid || ar_valid || err.valid)
        fail("outputs active during reset");
    end
    @(negedge clk);
    rst_n = 1;
    #1;
    engine_pause = 0;
  endtask

  task automatic phase_regs();
    xtab_chk = 1;
    for (int i = 0; i < NumSegments; i++) rb_do(12'(4 * i), 0, 4'hF, 0);
    rb_do(12'h100, 0, 4'hF, 0);
    rb_do(12'h040, 0, 4'hF, 0);
    rb_do(12'h104, 0, 4'hF, 0);
    rb_do(12'h104, 1, 4'hF, 32'h1);
    rb_do(12'h108, 0, 4'hF, 0);
    rb_do(12'hFFC, 0, 4'hF, 0);
    rb_do(12'h100, 1, 4'b0101, 32'hFFFF_FFFF);
    rb_do(12'h100, 0, 4'hF, 0);
    rb_do(12'h100, 1, 4'hF, 32'h0000_1000);
    xtab_chk = 0;
  endtask

  task automatic phase_latency();
    // One request at a time, every channel ready, R and B after one cycle.
    set_rates(0, 100, 0, 1);
    lat_mode = 1;
    for (int s = 0; s < NS; s++) begin
      if (!src_present(s)) continue;
      for (int k = 0; k < 4; k++) begin
        cur[s] = gen(s);
        cur[s].addr[27:24] = 4'h0;
        have[s] = 1;
        drain();
      end
    end
    lat_mode = 0;
  endtask

  // Waits until every request has completed and every AXI response has arrived, except the
  // responses the subordinate model holds (silent class).
  task automatic wait_done_but_silent();
    int unsigned n;
    bit busy;
    n = 0;
    do begin
      step();
      busy = 0;
      for (int s = 0; s < NS; s++) busy |= have[s];
      foreach (recs[i]) begin
        if (recs.exists(i) && !recs[i].completed) busy = 1;
        if (recs.exists(i) && !recs[i].axi_done && (cls(recs[i].q.addr) != C_SILENT)) busy = 1;
      end
      busy |= (exp_ev.size() != 0);
      n++;
      if (n > 20000) fail("requests not completed while the silent transactions are held");
    end while (busy);
  endtask

  // Presents one request and steps until it is accepted.
  task automatic issue_one(input mem_req_t q);
    int unsigned n;
    cur[q.src] = q;
    have[q.src] = 1;
    n = 0;
    while (have[q.src]) begin
      step();
      n++;
      if (n > 2000) fail($sformatf("request %p not accepted", q));
    end
  endtask

  // Nine transactions to a subordinate that does not answer: all nine time out; eight IDs go
  // into the timed-out ID table and free their slots, the ninth holds its slot (table full) and
  // raises the fatal event with its ID.
  // The manager keeps serving random traffic; a request with a timed-out ID waits until the late
  // response arrives; the late responses are dropped (a delivered one would match no request).
  task automatic phase_silent();
    mem_src_e srcs[9];
    mem_req_t held[9];
    int unsigned acc0;
    int unsigned acc1;
    int unsigned f0;
    f0 = n_fatal;
    srcs = '{
        MEM_SRC_CC_I,
        MEM_SRC_CC_D,
        MEM_SRC_IC,
        MEM_SRC_DC,
        MEM_SRC_SB,
        MEM_SRC_UNC,
        MEM_SRC_DBG,
        MEM_SRC_CC_D,
        MEM_SRC_IC
    };
    set_rates(0, 100, 0, 4);
    rb_do(12'h100, 1, 4'hF, 32'd100);
    silent_release = 0;
    avoid_id.delete();
    for (int j = 0; j < 9; j++) begin
      held[j] = gen(srcs[j]);
      held[j].addr[31:28] = 4'($urandom % 2);  // segments open to the compute sources
      held[j].addr[27:24] = C_SILENT;
      if (srcs[j] == MEM_SRC_IC) held[j].burst = 1;
      if (held[j].burst) held[j].size = 2'd3;
      avoid_id.push_back(id_of(held[j]));
      tmo_exact = 1;
      issue_one(held[j]);
      repeat (4) step();  // time-outs apart: the ninth finds the table full (fatal event)
    end
    // All nine complete with error within TIMEOUT + TmoSlack; nothing else is outstanding. The
    // ninth found the table full: one fatal event.
    repeat (100 + TmoSlack) step();
    if (n_fatal != f0 + 1)
      fail($sformatf("%0d fatal events for one time-out with the table full", n_fatal - f0));
    foreach (recs[i]) begin
      if (recs.exists(i) && !recs[i].completed)
        fail($sformatf("silent request %p did not time out", recs[i].q));
    end
    tmo_exact = 0;
    // New requests are still served: random traffic (other IDs) for 3000 cycles.
    acc0 = 0;
    for (int s = 0; s < NS; s++) acc0 += n_acc[s];
    open_only = 1;
    set_rates(40, 100, 0, 6);
    repeat (3000) step();
    for (int s = 0; s < NS; s++) rate[s] = 0;
    wait_done_but_silent();
    open_only = 0;
    acc1 = 0;
    for (int s = 0; s < NS; s++) acc1 += n_acc[s];
    $display("axim: 9 silent transactions timed out; %0d requests served afterwards", acc1 - acc0);
    $display(
        "axim: late transactions of the random traffic that timed out with the table full: %0d",
        n_fatal - f0 - 1);
    if (acc1 - acc0 < 500) fail("the manager served too few requests after the time-outs");
    // A request reusing a timed-out ID waits for the late response.
    begin
      mem_req_t q;
      q = held[1];
      q.addr[27:24] = 4'h0;
      q.write = 0;
      q.burst = 0;
      cur[q.src] = q;
      have[q.src] = 1;
      repeat (300) step();
      if (!have[q.src]) fail("a request with a timed-out ID was accepted before its late response");
      silent_release = 1;
      drain();
    end
    silent_release = 0;
    avoid_id.delete();
    rb_do(12'h100, 1, 4'hF, 32'h0000_1000);
  endtask


  // XTAB read compared with the model (the table's state settled).
  task automatic xtab_read(input int unsigned n_tab, input int unsigned n_held);
    if ((tab_n != n_tab) || (held_n != n_held))
      fail($sformatf(
           "model table %0d entries %0d held, phase expects %0d %0d", tab_n, held_n, n_tab, n_held
           ));
    xtab_chk = 1;
    rb_do(12'h104, 0, 4'hF, 0);
  endtask

  function automatic int unsigned accepted();
    int unsigned n;
    n = 0;
    for (int s = 0; s < NS; s++) n += n_acc[s];
    return n;
  endfunction

  // Table full, held slots, fatal events and the retire command (AXI chapter, Response
  // timeout; XTAB). Eight silent transactions fill the table; eight more time out with the
  // table full: each raises one fatal event with its ID (cause 5) and holds its slot; requests
  // with other IDs keep flowing while a slot is free; with eight held slots nothing is accepted;
  // a request whose ID is in the table waits, and is accepted after the retire command; the
  // retire frees every entry and held slot (XTAB reads 0) and traffic flows again.
  task automatic phase_xtab();
    mem_src_e srcs[4];
    mem_src_e srcs2[4];
    mem_req_t held[16];
    mem_req_t blk;
    int unsigned a0;
    int unsigned f0;
    int unsigned t0;
    srcs  = '{MEM_SRC_CC_D, MEM_SRC_DC, MEM_SRC_UNC, MEM_SRC_DBG};
    srcs2 = '{MEM_SRC_CC_D, MEM_SRC_UNC, MEM_SRC_DBG, MEM_SRC_IC};  // not the blocked source
    set_rates(0, 100, 0, 4);
    drain();
    xtab_chk = 1;
    rb_do(12'h100, 1, 4'hF, 32'd100);
    xtab_read(0, 0);
    silent_release = 0;
    avoid_id.delete();
    f0 = n_fatal;
    no_late = 1;
    for (int j = 0; j < 16; j++) begin
      held[j] = gen((j < 8) ? srcs[j%4] : srcs2[j%4]);
      held[j].addr[31:28] = 4'($urandom % 2);
      held[j].addr[27:24] = C_SILENT;
      avoid_id.push_back(id_of(held[j]));
    end
    for (int j = 0; j < 8; j++) begin
      issue_one(held[j]);
      repeat (4) step();
    end
    repeat (100 + TmoSlack) step();
    xtab_read(8, 0);
    if (n_fatal != f0) fail("fatal event before the table was full");
    // Writes that do not retire: bit 0 without strobe 0, strobe 0 without bit 0.
    rb_do(12'h104, 1, 4'hE, 32'hFFFF_FFFF);
    rb_do(12'h104, 1, 4'h1, 32'hFFFF_FFFE);
    xtab_read(8, 0);
    // A request with a timed-out ID is blocked; its source waits, the other sources flow.
    blk = held[1];
    blk.addr[27:24] = 4'h0;
    cur[blk.src] = blk;
    have[blk.src] = 1;
    for (int j = 8; j < 16; j++) begin
      issue_one(held[j]);
      repeat (4) step();
      if (j == 11) begin
        repeat (100 + TmoSlack) step();
        xtab_read(8, 4);
        a0 = accepted();
        open_only = 1;
        set_rates(0, 100, 0, 6);
        for (int s = 0; s < NS; s++) rate[s] = (s == int'(blk.src)) ? 0 : 40;
        repeat (1500) step();
        for (int s = 0; s < NS; s++) rate[s] = 0;
        wait_done_but_silent_except(blk.src);
        open_only = 0;
        $display("axim: 4 held slots: %0d requests of other IDs served", accepted() - a0);
        if (accepted() - a0 < 300) fail("too few requests served with 4 held slots");
        if (!have[blk.src]) fail("a request with an ID in the table was accepted");
      end
    end
    repeat (100 + TmoSlack) step();
    if (n_fatal != f0 + 8)
      fail($sformatf("%0d fatal events for 8 time-outs with the table full", n_fatal - f0));
    xtab_read(8, 8);
    // Every slot held: nothing is accepted.
    a0 = accepted();
    open_only = 1;
    for (int s = 0; s < NS; s++) rate[s] = 50;
    repeat (300) step();
    for (int s = 0; s < NS; s++) rate[s] = 0;
    if (accepted() != a0) fail("a request was accepted with every slot held");
    // The blocked request and the random ones still presented are accepted after the retire.
    t0 = cycle;
    rb_do(12'h104, 1, 4'h1, 32'h1);
    while (have[blk.src] && (cycle < t0 + 40)) step();
    if (have[blk.src]) fail("the blocked request was not accepted after the retire command");
    if (cycle > t0 + 20)
      fail($sformatf("blocked request accepted %0d cycles after the retire", cycle - t0));
    drain();
    open_only = 0;
    xtab_read(0, 0);
    // Traffic flows again, the retired IDs included.
    avoid_id.delete();
    a0 = accepted();
    open_only = 1;
    set_rates(40, 100, 0, 6);
    repeat (2000) step();
    drain();
    open_only = 0;
    $display("axim: after the retire: %0d requests served", accepted() - a0);
    if (accepted() - a0 < 500) fail("too few requests served after the retire");
    xtab_read(0, 0);
    xtab_chk = 0;
    no_late  = 0;
    rb_do(12'h100, 1, 4'hF, 32'h0000_1000);
  endtask

  // Like wait_done_but_silent, but a request still presented by source s is allowed (blocked).
  task automatic wait_done_but_silent_except(input int s0);
    int unsigned n;
    bit busy;
    n = 0;
    do begin
      step();
      busy = 0;
      for (int s = 0; s < NS; s++) if (s != s0) busy |= have[s];
      foreach (recs[i]) begin
        if (recs.exists(i) && !recs[i].completed) busy = 1;
        if (recs.exists(i) && !recs[i].axi_done && (cls(recs[i].q.addr) != C_SILENT)) busy = 1;
      end
      busy |= (exp_ev.size() != 0);
      n++;
      if (n > 20000) fail("requests not completed while the silent transactions are held");
    end while (busy);
  endtask

  // SLVERR and DECERR to single reads, refill bursts and writes of several sources.
  task automatic phase_errors();
    mem_src_e srcs[5];
    srcs = '{MEM_SRC_CC_D, MEM_SRC_DC, MEM_SRC_SB, MEM_SRC_UNC, MEM_SRC_DBG};
    set_rates(0, 100, 0, 4);
    for (int c = 0; c < 2; c++) begin
      for (int j = 0; j < 5; j++) begin
        for (int w = 0; w < 2; w++) begin
          mem_req_t q;
          q = gen(srcs[j]);
          q.addr[31:28] = 4'($urandom % 2);
          q.addr[27:24] = (c == 0) ? C_SLVERR : C_DECERR;
          if ((srcs[j] == MEM_SRC_CC_D) || (srcs[j] == MEM_SRC_DBG)) begin
            q.write = w;
            q.burst = !q.write && (j == 4);
            if (q.burst) q.size = 2'd3;
            q.addr = q.burst ? q.addr : q.addr & ~((32'h1 << q.size) - 1);
          end
          if (srcs[j] == MEM_SRC_DC) q.burst = w;
          if (q.burst) q.size = 2'd3;
          n_err_dir[2*int'(q.write)+c]++;
          issue_one(q);
          drain();
        end
      end
    end
    $display("axim: directed errors: read SLVERR %0d, read DECERR %0d, write SLVERR %0d, %s %0d",
             n_err_dir[0], n_err_dir[1], n_err_dir[2], "write DECERR", n_err_dir[3]);
  endtask

  // A write-back burst whose W beats the subordinate does not take for longer than TIMEOUT: the
  // W slice and the issue register fill with its first three beats, the slot times out (cause 3)
  // and its error acknowledge waits until the fourth beat has been accepted (write-back bursts:
  // one acknowledge, after the last beat as an AXI B). Then W flows again and the late B arrives.
  task automatic phase_wb_hold();
    mem_req_t q;
    int unsigned n;
    if (!Cfg.wb_dcache) return;
    set_rates(0, 100, 0, 4);
    drain();
    rb_do(12'h100, 1, 4'hF, 32'd100);
    silent_release = 0;
    q = gen(MEM_SRC_DC);
    q.write = 1;
    q.burst = 1;
    q.size = 2'd3;
    q.wstrb = 8'hFF;
    q.wuser = 0;
    q.addr[31:28] = 4'($urandom % 2);  // segments open to the compute sources
    q.addr[27:24] = C_SILENT;
    rate_w_rdy = 0;
    cur[MEM_SRC_DC] = q;
    have[MEM_SRC_DC] = 1;
    n = 0;
    while ((wb_rec < 0) || (wb_left > 1)) begin
      step();
      n++;
      if (n > 200) fail("write-back burst: three beats not accepted with W held");
    end
    repeat (110) step();  // past the time-out: no acknowledge yet, the fourth beat is not taken
    if (wb_left != 1) fail("write-back burst: fourth beat accepted with W held");
    rate_w_rdy = 100;
    wait_done_but_silent();
    silent_release = 1;
    drain();
    silent_release = 0;
    rb_do(12'h100, 1, 4'hF, 32'h0000_1000);
  endtask

  task automatic phase_random(input int unsigned cycles, input bit fixed);
    mix_kinds = 1;
    for (int unsigned c = 0; c < cycles; c += 500) begin
      if (!fixed) begin
        set_rates($urandom_range(10, 100), $urandom_range(20, 100), $urandom_range(0, 60),
                  $urandom_range(1, 30));
        interleave = $urandom % 2;
      end
      repeat (500) step();
    end
    mix_kinds = 0;
    drain();
  endtask

  initial begin
    rst_n = 0;
    engine_pause = 1;
    req_valid = '0;
    req = '0;
    rb_valid = 0;
    rb_req = '0;
    r_valid = 0;
    b_valid = 0;
    r = '0;
    b = '0;
    nrec = 0;
    interleave = 0;
    lat_mode = 0;
    open_only = 0;
    n_ev = 0;
    n_tmo = 0;
    n_den = 0;
    n_beats = 0;
    n_late_drop = 0;
    max_out = 0;
    tab_n = 0;
    held_n = 0;
    tab_chg = 0;
    retire_at = Never;
    n_fatal = 0;
    n_ambig = 0;
    xtab_chk = 0;
    no_late = 0;
    silent_release = 0;
    tmo_exact = 0;
    n_err_dir = '{default: 0};
    mix_kinds = 0;
    wb_rec = -1;
    wb_den = 0;
    wb_left = 0;
    wb_gap = 0;
    x_state = 0;
    x_rec = 0;
    x_q = '0;
    n_wb = 0;
    n_wb_den = 0;
    n_xrd = 0;
    n_xwr = 0;
    n_exo = 0;
    for (int s = 0; s < NS; s++) begin
      have[s] = 0;
      max_wait[s] = 0;
      n_acc[s] = 0;
    end
    for (int i = 0; i < NumSegments; i++) use_seg.push_back(4'(i));
    reg_reset();
    set_rates(0, 100, 0, 4);
    repeat (3) @(negedge clk);
    rst_n = 1;
    #1;
    engine_pause = 0;
    phase_regs();
    // Reset table: every segment closed to the compute sources (all denied locally).
    set_rates(30, 100, 0, 4);
    repeat (300) step();
    drain();
    program_segments();
    phase_latency();
    phase_errors();
    phase_wb_hold();
    phase_silent();
    phase_xtab();
    phase_random(20000, 0);
    // Constant requests from every source to open segments: worst wait, outstanding limit.
    open_only = 1;
    for (int s = 0; s < NS; s++) max_wait[s] = 0;
    set_rates(100, 100, 0, 6);
    interleave = 1;
    phase_random(6000, 1);
    $display("axim: worst wait per source %0d %0d %0d %0d %0d %0d %0d, max outstanding %0d",
             max_wait[0], max_wait[1], max_wait[2], max_wait[3], max_wait[4], max_wait[5],
             max_wait[6], max_out);
    for (int s = 0; s < NS; s++)
    if (max_wait[s] > 200) fail("a source waited more than 200 cycles");
    open_only = 0;
    // Response timeout with late responses.
    rb_do(12'h100, 1, 4'hF, 32'd300);
    phase_random(20000, 0);
    // Reset under traffic, then traffic with a new table.
    set_rates(80, 60, 20, 10);
    repeat (300) step();
    do_reset();
    set_rates(50, 100, 0, 4);
    repeat (200) step();
    drain();
    program_segments();
    rb_do(12'h100, 1, 4'hF, 32'd200);
    phase_random(5000, 0);
    $display(
        "axim: accepted %0d %0d %0d %0d %0d %0d %0d, R beats %0d, events %0d (timeouts %0d, %s",
        n_acc[0], n_acc[1], n_acc[2], n_acc[3], n_acc[4], n_acc[5], n_acc[6], n_beats, n_ev, n_tmo,
        $sformatf("denied %0d), late beats %0d", n_den, n_late_drop));
    $display("axim: time-outs near the edge of a full table (either cause accepted): %0d", n_ambig);
    $display(
        "axim: write-back bursts %0d (%0d denied), exclusive reads %0d, writes %0d, EXOKAY %0d",
        n_wb, n_wb_den, n_xrd, n_xwr, n_exo);
    if (Cfg.wb_dcache && (n_wb < 100)) fail("too few write-back bursts");
    if (Cfg.axi_exclusive && ((n_xwr < 50) || (n_exo < 50))) fail("too few exclusive pairs");
    $display("TEST PASSED");
    $finish;
  end

endmodule
