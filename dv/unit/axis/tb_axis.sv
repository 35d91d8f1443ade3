// tb_axis: unit test of idscp_axis_top against a reference written from the AXI subordinate
// chapter. An AXI host model issues INCR, WRAP and FIXED bursts of sizes 0..2 with random strobes
// and unaligned starts, reads and writes concurrently, with random valid timing (W may lead AW)
// and random back-pressure on B and R. Behind the DUT a TCM model (random grant, response exactly
// two cycles after the grant, error and poison windows, out-of-range answers) and register-bus
// models (random ready and latency, in-order answers, private writes and holes answered with an
// error) hold the memory the reads return. Checks:
//   every beat's TCM or register-bus request (address, master, hart, op, byte enables, data) in
//   order per channel, computed from the AXI4 burst rules; beats of holes and external addresses
//   never reach a port; R data and RRESP per beat (DECERR 0 data, SLVERR for TCM error or poison,
//   register error, unknown AXIS offset), RLAST, RID in AR order; B per burst in AW order with the
//   worst response, after the last beat's answer; valid and payload held until ready on B and R;
//   BOOT_CTRL release (set only, strobe, strap read back, cleared by reset); reset under traffic;
//   a 256-beat TCM read and write burst: latency and beats per cycle (printed);
//   err_o: one event per burst with an SLVERR beat (its first one): cause (TCM error, TCM poison,
//   register error, own-block offset), severity (poison deferred, others uncorrected), write,
//   ID, beat address, hart 0; none for DECERR or OKAY; events of one channel in order; dropped
//   events only with the lost flag set on a delivered one; directed poison reads and concurrent
//   erroring bursts on both channels.
`include "idscp_tb_cfg.svh"

module tb_axis;

  import idscp_pkg::*;
  import idscp_axi_pkg::*;

  localparam idscp_cfg_pkg::cfg_t Cfg = `IDSCP_TB_CFG;
  localparam int unsigned MaxCycles = 400_000;
  // TCM model windows (byte offsets inside the TCM windows).
  localparam logic [31:0] PoisonLo = ItcmBase + 32'h400;
  localparam logic [31:0] PoisonHi = ItcmBase + 32'h500;
  localparam logic [31:0] ErrLo = DtcmBase + 32'h800;
  localparam logic [31:0] ErrHi = DtcmBase + 32'h900;

  logic clk;
  logic rst_n;
  int unsigned cycle;

  logic aw_valid;
  logic aw_ready;
  axis_ax_t aw;
  logic w_valid;
  logic w_ready;
  axis_w_t w;
  logic b_valid;
  logic b_ready;
  axis_b_t b;
  logic ar_valid;
  logic ar_ready;
  axis_ax_t ar;
  logic r_valid;
  logic r_ready;
  axis_r_t r;
  // index 0: write channel port, 1: read channel port
  logic [1:0] t_valid;
  logic [1:0] t_ready;
  tcm_req_t [1:0] t_req;
  logic [1:0] t_rsp_valid;
  tcm_rsp_t [1:0] t_rsp;
  logic [1:0] g_valid;
  logic [1:0] g_ready;
  rb_req_t [1:0] g_req;
  logic [1:0] g_rsp_valid;
  rb_rsp_t [1:0] g_rsp;
  logic boot_hold;
  logic boot_release;
  err_event_t err;

  idscp_axis_top #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .s_aw_valid_i    (aw_valid),
      .s_aw_ready_o    (aw_ready),
      .s_aw_i          (aw),
      .s_w_valid_i     (w_valid),
      .s_w_ready_o     (w_ready),
      .s_w_i           (w),
      .s_b_valid_o     (b_valid),
      .s_b_ready_i     (b_ready),
      .s_b_o           (b),
      .s_ar_valid_i    (ar_valid),
      .s_ar_ready_o    (ar_ready),
      .s_ar_i          (ar),
      .s_r_valid_o     (r_valid),
      .s_r_ready_i     (r_ready),
      .s_r_o           (r),
      .tcmw_req_valid_o(t_valid[0]),
      .tcmw_req_ready_i(t_ready[0]),
      .tcmw_req_o      (t_req[0]),
      .tcmw_rsp_valid_i(t_rsp_valid[0]),
      .tcmw_rsp_i      (t_rsp[0]),
      .tcmr_req_valid_o(t_valid[1]),
      .tcmr_req_ready_i(t_ready[1]),
      .tcmr_req_o      (t_req[1]),
      .tcmr_rsp_valid_i(t_rsp_valid[1]),
      .tcmr_rsp_i      (t_rsp[1]),
      .rbw_req_valid_o (g_valid[0]),
      .rbw_req_ready_i (g_ready[0]),
      .rbw_req_o       (g_req[0]),
      .rbw_rsp_valid_i (g_rsp_valid[0]),
      .rbw_rsp_i       (g_rsp[0]),
      .rbr_req_valid_o (g_valid[1]),
      .rbr_req_ready_i (g_ready[1]),
      .rbr_req_o       (g_req[1]),
      .rbr_rsp_valid_i (g_rsp_valid[1]),
      .rbr_rsp_i       (g_rsp[1]),
      .boot_hold_i     (boot_hold),
      .boot_release_o  (boot_release),
      .err_o           (err)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  function automatic void fail(input string msg);
    $display("TEST FAILED: %s (cycle %0d)", msg, cycle);
    $fatal(1, "tb_axis: %s", msg);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) fail("watchdog: cycle limit reached");
  end

  // ---------------------------------------------------------------------------------------------
  // Beat and burst bookkeeping
  // ---------------------------------------------------------------------------------------------
  localparam int K_TCM = 0;
  localparam int K_RB = 1;
  localparam int K_LOCAL = 2;
  localparam int K_DEC = 3;

  typedef struct {
    int kind;
    logic [31:0] addr;
    logic [31:0] data;  // write data, or read data once known
    logic [3:0] strb;
    bit known;  // read data and response known (target answered)
    axi_resp_e resp;
    int burst;  // burst number in its channel
    bit last;
    logic [3:0] id;
    int cause;  // error event cause of an SLVERR beat (0: none)
  } beat_t;

  // Error event causes of the subordinate chapter (syndrome[2:0]).
  localparam int CauseTcm = 1;
  localparam int CausePoison = 2;
  localparam int CauseRb = 3;
  localparam int CauseOwn = 4;
  err_event_t ev_exp[2][$];  // expected events per channel (0 write, 1 read), in order
  err_event_t ev_obs[2][$];  // observed events per channel
  bit r_logged;  // the read burst being returned already produced its expected event
  int unsigned n_ev_cause[5];
  int unsigned n_ev_lost;

  function automatic err_event_t exp_event(input beat_t bt, input bit write);
    err_event_t e;
    e = '0;
    e.valid = 1;
    e.src = ERR_SRC_AXIS;
    e.sev = (bt.cause == CausePoison) ? SEV_DEFERRED : SEV_UNCORRECTED;
    e.hart = '0;
    e.addr = bt.addr;
    e.syndrome = {7'h0, 1'b0, bt.id, write, 3'(bt.cause)};
    return e;
  endfunction

  // Expected requests at the TCM / register-bus ports, per channel (0 write, 1 read): indices
  // into the beat list of the channel.
  beat_t wbeats[$];  // write beats in order (W stream)
  beat_t rbeats[$];  // read beats in order (R stream)
  int unsigned w_tcm_q[$];  // absolute write-beat numbers expected at tcmw, in order
  int unsigned w_rb_q[$];
  int unsigned r_tcm_q[$];
  int unsigned r_rb_q[$];
  int unsigned wbase;  // absolute number of wbeats[0]
  int unsigned rbase;
  // Write bursts: expected B.
  typedef struct {
    logic [3:0]  id;
    int unsigned nbeats;
    int unsigned answered;
    axi_resp_e   resp;
  } wburst_t;
  wburst_t wb_q[$];
  int unsigned wb_base;
  int unsigned w_beat_burst[int];  // absolute write beat -> absolute burst

  // Host stimulus queues.
  axis_ax_t aw_q[$];
  axis_w_t w_q[$];
  axis_ax_t ar_q[$];
  int unsigned rate_aw;
  int unsigned rate_w;
  int unsigned rate_ar;
  int unsigned rate_b;
  int unsigned rate_r;
  int unsigned rate_tg;  // TCM grant rate
  int unsigned rate_rb;
  bit local_ok;  // beats of the own block expected (release bit stable)
  bit boot_chk;  // compare boot_release_o with the model

  // Target models.
  logic [7:0] tmem[int];
  int tdue[2][$];
  tcm_rsp_t trsp[2][$];
  logic [31:0] gmem[int];
  int gdue[2][$];
  rb_rsp_t grsp[2][$];
  int unsigned g_lat_max;
  bit boot_rel_model;

  // Previous-cycle state for the stability checks.
  bit b_prev;
  axis_b_t b_prev_p;
  bit r_prev;
  axis_r_t r_prev_p;
  bit t_prev[2];
  tcm_req_t t_prev_p[2];
  bit g_prev[2];
  rb_req_t g_prev_p[2];

  // Counters and measurements.
  int unsigned n_wb;
  int unsigned n_rb;
  int unsigned n_resp[4];
  int unsigned first_tr_cycle;
  int unsigned last_r_cycle;
  int unsigned first_r_cycle;
  int unsigned r_count;
  int unsigned tg_cycle[$];  // grant cycles of tcmr, for the R latency check
  bit meas;
  int unsigned ar_acc_cycle;
  int unsigned first_trq_cycle;
  int unsigned last_tw_grant;
  int unsigned b_cycle;
  int unsigned w_first_cycle;

  function automatic logic [7:0] init_byte(input logic [31:0] a);
    return a[7:0] ^ a[15:8] ^ 8'h5A;
  endfunction

  function automatic logic [7:0] rd_byte(input logic [31:0] a);
    return tmem.exists(a) ? tmem[a] : init_byte(a);
  endfunction

  function automatic bit tcm_in_range(input logic [31:0] a);
    if (a[31:20] == 12'h000) return a[19:0] < Cfg.itcm_bytes;
    if (a[31:20] == 12'h001) return a[19:0] < Cfg.dtcm_bytes;
    return 0;
  endfunction

  // Register-bus model answer (the fabric's behaviour: private writes and holes are errors).
  function automatic bit rb_err(input rb_req_t q);
    if (q.addr[31:16] == SharedRegBase[31:16]) return q.addr[15:12] > 4;
    if (q.addr[31:16] == PrivRegBase[31:16]) return q.write || (q.addr[15:12] > 5);
    return 1;
  endfunction

  function automatic logic [31:0] greg(input logic [31:0] wa);
    return gmem.exists(wa) ? gmem[wa] : (wa ^ 32'hC3C3_0000);
  endfunction

  // Target of a burst from its start address.
  function automatic int kind_of(input logic [31:0] a);
    case (decode_region(
        a
    ))
      REGION_ITCM, REGION_DTCM: return K_TCM;
      REGION_SHARED, REGION_PRIVATE: return K_RB;
      REGION_AXIS: return K_LOCAL;
      default: return K_DEC;
    endcase
  endfunction

  // AXI4 beat address.
  function automatic logic [31:0] beat_addr(input axis_ax_t x, input int i);
    int unsigned nb;
    logic [31:0] al;
    int unsigned tot;
    logic [31:0] lo;
    logic [31:0] a;
    nb = 1 << x.size;
    al = x.addr & ~(nb - 1);
    case (x.burst)
      AXI_BURST_FIXED: return x.addr;
      AXI_BURST_INCR:  return (i == 0) ? x.addr : al + i * nb;
      default: begin
        tot = nb * (x.len + 1);
        lo  = x.addr & ~(tot - 1);
        a   = x.addr + i * nb;
        if (a >= lo + tot) a -= tot;
        return a;
      end
    endcase
  endfunction

  // Random strobe inside the byte lanes of beat address a with size s.
  function automatic logic [3:0] lanes(input logic [31:0] a, input int s);
    logic [3:0] m;
    int unsigned nb;
    nb = 1 << s;
    m  = '0;
    for (int k = 0; k < 4; k++) begin
      if ((k >= a[1:0]) && (k < ((a[1:0] & ~(nb - 1)) + nb))) m[k] = 1;
    end
    return m;
  endfunction

  // Expected response of one beat to a target (address-determined parts).
  function automatic axi_resp_e local_resp(input logic [31:0] a);
    return (a[11:2] == 0) ? AXI_RESP_OKAY : AXI_RESP_SLVERR;
  endfunction

  function automatic axi_resp_e worst(input axi_resp_e x, input axi_resp_e y);
    if ((x == AXI_RESP_DECERR) || (y == AXI_RESP_DECERR)) return AXI_RESP_DECERR;
    if ((x == AXI_RESP_SLVERR) || (y == AXI_RESP_SLVERR)) return AXI_RESP_SLVERR;
    return AXI_RESP_OKAY;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Burst generation
  // ---------------------------------------------------------------------------------------------
  function automatic logic [31:0] rand_start(input bit write);
    int k;
    k = $urandom % 100;
    if (k < 30) return ItcmBase + ($urandom % (Cfg.itcm_bytes / 2));
    if (k < 36) return PoisonLo + ($urandom % 32'h100);
    if (k < 60) return DtcmBase + ($urandom % Cfg.dtcm_bytes);
    if (k < 64) return ErrLo + ($urandom % 32'h100);
    if (k < 66) return DtcmBase + Cfg.dtcm_bytes + ($urandom % 32'h1000);
    if (k < 76) return SharedRegBase + (($urandom % 6) << 12) + ($urandom % 32'h1000);
    if (k < 84) return PrivRegBase + (($urandom % 7) << 12) + ($urandom % 32'h1000);
    if (k < 90) begin
      if (write) return AxisRegBase + 32'h4 + ($urandom % 32'hFF0);
      return AxisRegBase + ($urandom % 32'h40);
    end
    case ($urandom % 3)
      0: return 32'h0030_0000 + ($urandom % 32'h1000);
      1: return 32'h4000_0000 + ($urandom % 32'h10000);
      default: return FastPageBase + ($urandom % 32'h800);
    endcase
  endfunction

  function automatic axis_ax_t gen_burst(input bit write, input int maxlen);
    axis_ax_t x;
    int unsigned nb;
    logic [31:0] a;
    x = '0;
    x.id = 4'($urandom);
    x.prot = 3'($urandom);
    x.size = 3'($urandom % 3);
    nb = 1 << x.size;
    a = rand_start(write);
    case ($urandom % 3)
      0: begin
        x.burst = AXI_BURST_INCR;
        x.len   = 8'($urandom % maxlen);
        // Stay inside the 4 KB page.
        if ((a & 32'hFFF & ~(nb - 1)) + (x.len + 1) * nb > 32'h1000)
          a = (a & ~32'hFFF) + 32'h1000 - (x.len + 1) * nb + (a & (nb - 1));
      end
      1: begin
        x.burst = AXI_BURST_WRAP;
        x.len = 8'((2 << ($urandom % 4)) - 1);
        a = a & ~(nb - 1);
      end
      default: begin
        x.burst = AXI_BURST_FIXED;
        x.len   = 8'($urandom % 16);
      end
    endcase
    // Start addresses of the own block and of the DTCM error windows keep their region.
    x.addr = a;
    return x;
  endfunction

  // Queue a write burst: AW, W beats, expected target requests and B.
  task automatic add_write(input axis_ax_t x, input bit ovr = 0, input logic [31:0] od = '0,
                           input logic [3:0] os = '0);
    wburst_t wbq;
    int k;
    k = kind_of(x.addr);
    wbq.id = x.id;
    wbq.nbeats = x.len + 1;
    wbq.answered = 0;
    wbq.resp = AXI_RESP_OKAY;
    aw_q.push_back(x);
    for (int i = 0; i <= x.len; i++) begin
      beat_t bt;
      axis_w_t wv;
      int unsigned abs_n;
      bt.kind = k;
      bt.addr = beat_addr(x, i);
      bt.data = $urandom;
      bt.strb = lanes(bt.addr, x.size) & 4'($urandom);
      if (($urandom % 8) == 0) bt.strb = lanes(bt.addr, x.size);
      if (ovr) begin
        bt.data = od;
        bt.strb = os;
      end else if ((k == K_LOCAL) && (bt.addr[11:2] == 0)) bt.data[0] = 1'b0;
      bt.known = 0;
      bt.resp = AXI_RESP_OKAY;
      bt.burst = wb_base + wb_q.size();
      bt.last = (i == x.len);
      bt.id = x.id;
      bt.cause = 0;
      if (k == K_DEC) bt.resp = AXI_RESP_DECERR;
      if (k == K_LOCAL) bt.resp = local_resp(bt.addr);
      if ((k == K_LOCAL) && (bt.resp == AXI_RESP_SLVERR)) bt.cause = CauseOwn;
      if ((k == K_DEC) || (k == K_LOCAL)) bt.known = 1;
      wbq.resp = worst(wbq.resp, bt.resp);
      abs_n = wbase + wbeats.size();
      if (k == K_TCM) w_tcm_q.push_back(abs_n);
      if (k == K_RB) w_rb_q.push_back(abs_n);
      if (bt.known) wbq.answered++;
      w_beat_burst[abs_n] = bt.burst;
      wbeats.push_back(bt);
      wv.data = bt.data;
      wv.strb = bt.strb;
      wv.last = bt.last;
      w_q.push_back(wv);
    end
    wb_q.push_back(wbq);
  endtask

  task automatic add_read(input axis_ax_t x);
    int k;
    k = kind_of(x.addr);
    ar_q.push_back(x);
    for (int i = 0; i <= x.len; i++) begin
      beat_t bt;
      int unsigned abs_n;
      bt.kind = k;
      bt.addr = beat_addr(x, i);
      bt.data = '0;
      bt.strb = 4'hF;
      bt.known = 0;
      bt.resp = AXI_RESP_OKAY;
      bt.burst = 0;
      bt.last = (i == x.len);
      bt.id = x.id;
      bt.cause = 0;
      abs_n = rbase + rbeats.size();
      if (k == K_DEC) begin
        bt.resp  = AXI_RESP_DECERR;
        bt.known = 1;
      end
      if (k == K_LOCAL) begin
        bt.resp  = local_resp(bt.addr);
        bt.known = 1;
        if (bt.resp == AXI_RESP_SLVERR) bt.cause = CauseOwn;
        if (bt.resp == AXI_RESP_OKAY) bt.data = {30'h0, boot_hold, boot_rel_model};
        else bt.strb = 4'h0;  // data not checked
        if (!local_ok) bt.strb = 4'h0;
      end
      if (k == K_TCM) r_tcm_q.push_back(abs_n);
      if (k == K_RB) r_rb_q.push_back(abs_n);
      rbeats.push_back(bt);
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Target models: check the request of the next expected beat, answer it
  // ---------------------------------------------------------------------------------------------
  task automatic tcm_grant(input int ch, input tcm_req_t q);
    int unsigned n;
    beat_t bt;
    tcm_rsp_t o;
    logic [31:0] a;
    logic [7:0] be_exp;
    if (ch == 0) begin
      if (w_tcm_q.size() == 0) fail("tcmw: request without a TCM write beat");
      n  = w_tcm_q.pop_front();
      bt = wbeats[n-wbase];
    end else begin
      if (r_tcm_q.size() == 0) fail("tcmr: request without a TCM read beat");
      n  = r_tcm_q.pop_front();
      bt = rbeats[n-rbase];
    end
    a = bt.addr & ~32'h3;
    be_exp = (ch == 0) ? (8'(bt.strb) << (4 * a[2])) : (8'hF << (4 * a[2]));
    if ((q.master != TCM_MST_EXT) || (q.hart != 0) || (q.addr != a) ||
        (q.op != ((ch == 0) ? TCM_OP_WRITE : TCM_OP_READ)) || (q.be != be_exp) ||
        ((ch == 0) && (q.wdata != {bt.data, bt.data})))
      fail($sformatf(
           "tcm%s: request %p, expected addr %h be %h data %h",
           (ch == 0) ? "w" : "r",
           q,
           a,
           be_exp,
           bt.data
           ));
    o = '0;
    o.tag = q.tag;
    if (!tcm_in_range(a) || ((a >= ErrLo) && (a < ErrHi))) o.error = 1;
    if ((ch == 1) && (a >= PoisonLo) && (a < PoisonHi)) o.poison = 1;
    if (ch == 0) begin
      if (!o.error) begin
        for (int i = 0; i < 4; i++) if (bt.strb[i]) tmem[a+i] = bt.data[8*i+:8];
      end
      last_tw_grant = cycle;
    end else begin
      for (int i = 0; i < 8; i++) o.rdata[8*i+:8] = rd_byte({a[31:3], 3'b000} + i);
      if (o.error) o.rdata = '0;
      bt.data = o.rdata[32*a[2]+:32];
      tg_cycle.push_back(cycle);
    end
    bt.resp  = (o.error || o.poison) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    bt.cause = o.error ? CauseTcm : o.poison ? CausePoison : 0;
    bt.known = 1;
    if (ch == 0) begin
      wbeats[n-wbase] = bt;
      beat_answered(n, bt.resp);
    end else rbeats[n-rbase] = bt;
    tdue[ch].push_back(cycle + 2);
    trsp[ch].push_back(o);
  endtask

  task automatic beat_answered(input int unsigned n, input axi_resp_e rsp);
    int unsigned bi;
    bi = w_beat_burst[n];
    wb_q[bi-wb_base].answered++;
    wb_q[bi-wb_base].resp = worst(wb_q[bi-wb_base].resp, rsp);
    w_beat_burst.delete(n);
  endtask

  task automatic rb_accept(input int ch, input rb_req_t q);
    int unsigned n;
    beat_t bt;
    rb_rsp_t o;
    logic [31:0] a;
    if (ch == 0) begin
      if (w_rb_q.size() == 0) fail("rbw: request without a register write beat");
      n  = w_rb_q.pop_front();
      bt = wbeats[n-wbase];
    end else begin
      if (r_rb_q.size() == 0) fail("rbr: request without a register read beat");
      n  = r_rb_q.pop_front();
      bt = rbeats[n-rbase];
    end
    a = bt.addr & ~32'h3;
    if ((q.master != RB_MST_EXT) || (q.hart != 0) || (q.addr != a) || (q.write != (ch == 0)) ||
        (q.strb != ((ch == 0) ? bt.strb : 4'hF)) || ((ch == 0) && (q.wdata != bt.data)))
      fail($sformatf(
           "rb%s: request %p, expected addr %h strb %h data %h",
           (ch == 0) ? "w" : "r",
           q,
           a,
           bt.strb,
           bt.data
           ));
    o.error = rb_err(q);
    o.rdata = '0;
    if (ch == 0) begin
      if (!o.error) begin
        logic [31:0] v;
        v = greg(a);
        for (int i = 0; i < 4; i++) if (q.strb[i]) v[8*i+:8] = q.wdata[8*i+:8];
        gmem[a] = v;
      end
    end else if (!o.error) o.rdata = greg(a);
    else o.rdata = 32'hBAD0_0000 | a[15:0];  // the chapter: data as returned
    bt.resp  = o.error ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    bt.cause = o.error ? CauseRb : 0;
    bt.known = 1;
    if (ch == 0) begin
      wbeats[n-wbase] = bt;
      beat_answered(n, bt.resp);
    end else begin
      bt.data = o.rdata;
      rbeats[n-rbase] = bt;
    end
    // In-order answers, 1..g_lat_max cycles after acceptance, at most one per cycle.
    begin
      int d;
      d = cycle + $urandom_range(1, g_lat_max);
      if ((gdue[ch].size() != 0) && (d <= gdue[ch][$])) d = gdue[ch][$] + 1;
      gdue[ch].push_back(d);
      grsp[ch].push_back(o);
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Cycle engine
  // ---------------------------------------------------------------------------------------------
  event step_done;
  bit engine_pause;
  bit w_lead;  // allow W beats ahead of their AW
  bit aw_done;
  bit w_done;
  bit ar_done;
  int unsigned aw_sent;  // AW handshakes
  int unsigned w_sent_bursts;  // bursts whose W beats were all sent

  task automatic cycle_body();
    bit aw_hs;
    bit w_hs;
    bit ar_hs;
    bit b_hs;
    bit r_hs;
    logic [1:0] t_hs;
    logic [1:0] g_hs;
    // ---- drive the host and the target models
    // A handshake of the last cycle drops valid now (valid and payload held until then).
    if (aw_done) aw_valid = 0;
    if (w_done) w_valid = 0;
    if (ar_done) ar_valid = 0;
    aw_done = 0;
    w_done  = 0;
    ar_done = 0;
    if (!aw_valid && (aw_q.size() != 0) && (($urandom % 100) < rate_aw)) begin
      aw_valid = 1;
      aw = aw_q.pop_front();
    end
    if (!w_valid && (w_q.size() != 0) && (($urandom % 100) < rate_w) &&
        (w_lead || (w_sent_bursts < aw_sent + (aw_valid ? 1 : 0)))) begin
      w_valid = 1;
      w = w_q.pop_front();
    end
    if (!ar_valid && (ar_q.size() != 0) && (($urandom % 100) < rate_ar)) begin
      ar_valid = 1;
      ar = ar_q.pop_front();
    end
    b_ready = ($urandom % 100) < rate_b;
    r_ready = ($urandom % 100) < rate_r;
    for (int ch = 0; ch < 2; ch++) begin
      t_ready[ch] = ($urandom % 100) < rate_tg;
      g_ready[ch] = ($urandom % 100) < rate_rb;
      t_rsp_valid[ch] = (tdue[ch].size() != 0) && (tdue[ch][0] == cycle);
      t_rsp[ch] = t_rsp_valid[ch] ? trsp[ch][0] : tcm_rsp_t'({$urandom, $urandom, $urandom});
      if (t_rsp_valid[ch]) begin
        void'(tdue[ch].pop_front());
        void'(trsp[ch].pop_front());
      end
      g_rsp_valid[ch] = (gdue[ch].size() != 0) && (gdue[ch][0] == cycle);
      g_rsp[ch] = g_rsp_valid[ch] ? grsp[ch][0] : rb_rsp_t'({$urandom, $urandom});
      if (g_rsp_valid[ch]) begin
        void'(gdue[ch].pop_front());
        void'(grsp[ch].pop_front());
      end
    end
    #1;
    aw_hs = aw_valid && aw_ready;
    w_hs  = w_valid && w_ready;
    ar_hs = ar_valid && ar_ready;
    b_hs  = b_valid && b_ready;
    r_hs  = r_valid && r_ready;
    t_hs  = t_valid & t_ready;
    g_hs  = g_valid & g_ready;
    // ---- stability of the DUT's outputs
    if (b_prev && !(b_valid && (b == b_prev_p))) fail("B dropped or changed before ready");
    if (r_prev && !(r_valid && (r == r_prev_p))) fail("R dropped or changed before ready");
    for (int ch = 0; ch < 2; ch++) begin
      if (t_prev[ch] && !(t_valid[ch] && (t_req[ch] == t_prev_p[ch])))
        fail($sformatf("TCM request %0d dropped or changed before ready", ch));
      if (g_prev[ch] && !(g_valid[ch] && (g_req[ch] == g_prev_p[ch])))
        fail($sformatf("register request %0d dropped or changed before ready", ch));
      t_prev[ch]   = t_valid[ch] && !t_ready[ch];
      t_prev_p[ch] = t_req[ch];
      g_prev[ch]   = g_valid[ch] && !g_ready[ch];
      g_prev_p[ch] = g_req[ch];
    end
    b_prev   = b_valid && !b_ready;
    b_prev_p = b;
    r_prev   = r_valid && !r_ready;
    r_prev_p = r;
    // ---- target models
    for (int ch = 0; ch < 2; ch++) begin
      if (t_hs[ch]) begin
        tcm_grant(ch, t_req[ch]);
        if ((ch == 1) && meas && (first_trq_cycle == 0)) first_trq_cycle = cycle;
      end
      if (g_hs[ch]) rb_accept(ch, g_req[ch]);
    end
    // ---- host side
    if (aw_hs) begin
      aw_done = 1;
      aw_sent++;
    end
    if (w_hs) begin
      if (w.last) w_sent_bursts++;
      w_done = 1;
      if (meas && (w_first_cycle == 0)) w_first_cycle = cycle;
    end
    if (ar_hs) begin
      ar_done = 1;
      ar_acc_cycle = cycle;
    end
    if (b_hs) begin
      wburst_t e;
      if (wb_q.size() == 0) fail("B without a write burst");
      e = wb_q[0];
      if (e.answered != e.nbeats) fail("B before the answer of the burst's last beat");
      if ((b.id != e.id) || (b.resp != e.resp))
        fail($sformatf("B id %h resp %0d, expected id %h resp %0d", b.id, b.resp, e.id, e.resp));
      void'(wb_q.pop_front());
      wb_base++;
      // Retire the burst's write beats; the first SLVERR beat gives the expected event.
      begin
        bit logged;
        logged = 0;
        while ((wbeats.size() != 0) && (wbeats[0].burst < wb_base)) begin
          if (!logged && (wbeats[0].resp == AXI_RESP_SLVERR)) begin
            ev_exp[0].push_back(exp_event(wbeats[0], 1));
            logged = 1;
          end
          void'(wbeats.pop_front());
          wbase++;
        end
      end
      n_wb++;
      n_resp[e.resp]++;
      b_cycle = cycle;
    end
    if (r_hs) begin
      beat_t e;
      if (rbeats.size() == 0) fail("R without a read beat");
      e = rbeats[0];
      if (!e.known) fail($sformatf("R beat for %h before its target answered", e.addr));
      if ((r.id != e.id) || (r.resp != e.resp) || (r.last != e.last))
        fail($sformatf(
             "R addr %h: id %h resp %0d last %0b, expected id %h resp %0d last %0b",
             e.addr,
             r.id,
             r.resp,
             r.last,
             e.id,
             e.resp,
             e.last
             ));
      if ((e.kind == K_DEC) && (r.data != 0)) fail("DECERR read data not 0");
      if (!r_logged && (e.resp == AXI_RESP_SLVERR)) begin
        ev_exp[1].push_back(exp_event(e, 0));
        r_logged = 1;
      end
      if (e.last) r_logged = 0;
      if ((e.kind != K_DEC) && (e.strb != 0) && (r.data != e.data))
        fail($sformatf("R addr %h: data %h, expected %h", e.addr, r.data, e.data));
      void'(rbeats.pop_front());
      rbase++;
      n_rb++;
      n_resp[e.resp]++;
      if (r_count == 0) first_r_cycle = cycle;
      r_count++;
      last_r_cycle = cycle;
      if (meas) begin
        int unsigned g;
        g = tg_cycle.pop_front();
        if (rate_r == 100 && cycle != g + 3)
          fail($sformatf("R beat %0d cycles after its TCM grant", cycle - g));
      end
    end
    if (!meas) tg_cycle.delete();
    // ---- error events
    if (err.valid) begin
      err_event_t o;
      if ((err.src != ERR_SRC_AXIS) || (err.hart != 0) || (err.syndrome[15:9] != 0))
        fail($sformatf("err_o %p: source, hart or syndrome bits", err));
      o = err;
      ev_obs[1-int'(err.syndrome[3])].push_back(o);
    end
    if (boot_chk && (boot_release != boot_rel_model)) fail("boot_release_o differs from the model");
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
    return (aw_q.size() == 0) && (w_q.size() == 0) && (ar_q.size() == 0) &&
        (!aw_valid || aw_done) && (!w_valid || w_done) && (!ar_valid || ar_done) &&
        (wb_q.size() == 0) && (rbeats.size() == 0) &&
        (tdue[0].size() == 0) && (tdue[1].size() == 0) && (gdue[0].size() == 0) &&
        (gdue[1].size() == 0);
  endfunction

  task automatic drain();
    int unsigned n;
    n = 0;
    while (!quiet()) begin
      step();
      n++;
      if (n > 20000) begin
        $display("drain: aw_q %0d w_q %0d ar_q %0d aw/w/ar valid %0b%0b%0b wb_q %0d rbeats %0d",
                 aw_q.size(), w_q.size(), ar_q.size(), aw_valid, w_valid, ar_valid, wb_q.size(),
                 rbeats.size());
        $display("drain: ready aw/w/ar %0b%0b%0b b_valid %0b r_valid %0b tcm valid %b rb valid %b",
                 aw_ready, w_ready, ar_ready, b_valid, r_valid, t_valid, g_valid);
        fail("drain: bursts not completed");
      end
    end
    if ((w_tcm_q.size() != 0) || (w_rb_q.size() != 0) || (r_tcm_q.size() != 0) ||
        (r_rb_q.size() != 0))
      fail("drain: beats expected at a target never arrived");
    // Events trail the responses by a few cycles.
    repeat (6) step();
    check_events();
  endtask

  // Observed events of each channel equal the expected ones in order; with a lost flag seen on
  // the channel, they are an ordered subsequence of the expected ones.
  task automatic check_events();
    for (int ch = 0; ch < 2; ch++) begin
      bit lost;
      int k;
      lost = 0;
      foreach (ev_obs[ch][i]) lost |= ev_obs[ch][i].syndrome[8];
      k = 0;
      foreach (ev_obs[ch][i]) begin
        err_event_t o;
        o = ev_obs[ch][i];
        o.syndrome[8] = 0;
        while ((k < ev_exp[ch].size()) && lost && (ev_exp[ch][k] != o)) k++;
        if ((k >= ev_exp[ch].size()) || (ev_exp[ch][k] != o))
          fail($sformatf(
               "%s channel: event %p not expected (next expected %p)",
               (ch == 0) ? "write" : "read",
               ev_obs[ch][i],
               (k < ev_exp[ch].size()) ? ev_exp[ch][k] : err_event_t'('0)
               ));
        n_ev_cause[o.syndrome[2:0]]++;
        k++;
      end
      if (!lost && (k != ev_exp[ch].size()))
        fail($sformatf(
             "%s channel: %0d events expected, %0d seen",
             (ch == 0) ? "write" : "read",
             ev_exp[ch].size(),
             ev_obs[ch].size()
             ));
      if (lost) n_ev_lost++;
      ev_exp[ch].delete();
      ev_obs[ch].delete();
    end
  endtask

  task automatic clear_expect();
    aw_q.delete();
    w_q.delete();
    ar_q.delete();
    wbeats.delete();
    rbeats.delete();
    w_tcm_q.delete();
    w_rb_q.delete();
    r_tcm_q.delete();
    r_rb_q.delete();
    wb_q.delete();
    w_beat_burst.delete();
    for (int ch = 0; ch < 2; ch++) begin
      tdue[ch].delete();
      trsp[ch].delete();
      gdue[ch].delete();
      grsp[ch].delete();
      t_prev[ch] = 0;
      g_prev[ch] = 0;
    end
    tg_cycle.delete();
    for (int ch = 0; ch < 2; ch++) begin
      ev_exp[ch].delete();
      ev_obs[ch].delete();
    end
    r_logged = 0;
    b_prev = 0;
    r_prev = 0;
    aw_valid = 0;
    w_valid = 0;
    ar_valid = 0;
    aw_done = 0;
    w_done = 0;
    ar_done = 0;
    aw_sent = 0;
    w_sent_bursts = 0;
    wbase = 0;
    rbase = 0;
    wb_base = 0;
  endtask

  task automatic do_reset();
    #2;
    engine_pause = 1;
    rst_n = 0;
    clear_expect();
    t_rsp_valid = '0;
    g_rsp_valid = '0;
    boot_rel_model = 0;
    repeat (3) begin
      @(negedge clk);
      #1;
      if (b_valid || r_valid || (t_valid != 0) || (g_valid != 0) || boot_release)
        fail("outputs active during reset");
    end
    @(negedge clk);
    rst_n = 1;
    #1;
    engine_pause = 0;
  endtask

  // ---------------------------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------------------------
  task automatic set_rates(input int unsigned host, input int unsigned resp,
                           input int unsigned tgt);
    rate_aw = host;
    rate_w  = host;
    rate_ar = host;
    rate_b  = resp;
    rate_r  = resp;
    rate_tg = tgt;
    rate_rb = tgt;
  endtask

  task automatic phase_boot();
    axis_ax_t x;
    axis_w_t  wv;
    local_ok = 1;
    set_rates(100, 100, 100);
    for (int h = 0; h < 2; h++) begin
      boot_hold = h;
      x = '0;
      x.addr = AxisRegBase;
      x.size = 2;
      x.burst = AXI_BURST_INCR;
      add_read(x);
      drain();
    end
    // Writing 0, or 1 without strobe 0: no effect. Writing 1 with strobe 0: release.
    for (int k = 0; k < 3; k++) begin
      x = '0;
      x.addr = AxisRegBase;
      x.size = 2;
      x.burst = AXI_BURST_INCR;
      if (k == 2) boot_chk = 0;
      add_write(x, 1, (k == 0) ? 32'h0 : 32'hFFFF_FFFF, (k == 1) ? 4'hE : 4'hF);
      drain();
      if (k == 2) begin
        boot_rel_model = 1;
        boot_chk = 1;
      end
      step();
      add_read(x);
      drain();
    end
    // Writing 0 afterwards does not clear it.
    add_write(x, 1, 32'h0, 4'hF);
    drain();
    add_read(x);
    drain();
    if (!boot_release) fail("boot release not set");
  endtask

  task automatic phase_random(input int unsigned nbursts, input int unsigned maxlen,
                              input bit fixed_rates = 0);
    local_ok = 1;
    for (int i = 0; i < nbursts; i++) begin
      if (($urandom % 2) == 0) add_write(gen_burst(1, maxlen));
      else add_read(gen_burst(0, maxlen));
      while ((aw_q.size() + ar_q.size()) > 6) step();
      if (!fixed_rates && ((i % 100) == 0)) begin
        set_rates($urandom_range(30, 100), $urandom_range(20, 100), $urandom_range(20, 100));
        w_lead = $urandom % 2;
        g_lat_max = $urandom_range(1, 6);
      end
    end
    drain();
  endtask

  // Poisoned TCM reads answer SLVERR and log a deferred event; single-beat bursts with errors on
  // both channels back to back (events of both engines compete for err_o).
  task automatic phase_errors();
    axis_ax_t x;
    int unsigned c0[5];
    set_rates(100, 100, 100);
    c0 = n_ev_cause;
    x = '0;
    x.addr = PoisonLo + 32'h10;
    x.size = 2;
    x.len = 8'd3;
    x.burst = AXI_BURST_INCR;
    x.id = 4'h9;
    add_read(x);
    drain();
    if (n_ev_cause[CausePoison] != c0[CausePoison] + 1)
      fail("poisoned TCM read: no single poison event");
    for (int i = 0; i < 40; i++) begin
      x = '0;
      x.size = 2;
      x.burst = AXI_BURST_INCR;
      x.id = 4'(i);
      x.addr = ((i % 2) == 0) ? ErrLo + 32'(4 * i) : PoisonLo + 32'(4 * i);
      add_read(x);
      x.addr = ((i % 3) == 0) ? ErrLo + 32'(4 * i) : (SharedRegBase + 32'h8000 + 32'(4 * i));
      if ((i % 5) == 0) x.addr = AxisRegBase + 32'h10;
      add_write(x);
    end
    drain();
    for (int c = 1; c <= 4; c++) begin
      if (n_ev_cause[c] == c0[c]) fail($sformatf("directed errors: no event with cause %0d", c));
    end
  endtask

  task automatic phase_throughput();
    axis_ax_t x;
    set_rates(100, 100, 100);
    drain();
    // 256-beat INCR word read of the ITCM.
    x = '0;
    x.addr = ItcmBase + 32'h100;
    x.size = 2;
    x.len = 8'd255;
    x.burst = AXI_BURST_INCR;
    x.id = 4'h3;
    meas = 1;
    first_trq_cycle = 0;
    r_count = 0;
    add_read(x);
    drain();
    meas = 0;
    $display("axis: 256-beat TCM read: first TCM request %0d cycles after AR, %s",
             first_trq_cycle - ar_acc_cycle,
             $sformatf("%0d beats in %0d cycles (%0d.%02d beats/cycle)", r_count,
                       last_r_cycle - first_r_cycle + 1,
                       r_count / (last_r_cycle - first_r_cycle + 1),
                       (100 * r_count / (last_r_cycle - first_r_cycle + 1)) % 100));
    if (first_trq_cycle < ar_acc_cycle + 2) fail("first TCM read earlier than AR + 2");
    if (last_r_cycle - first_r_cycle + 1 != 256)
      fail("256-beat TCM read not at one beat per cycle");
    // 256-beat INCR write of the DTCM.
    x.addr = DtcmBase + 32'h1000;
    x.id = 4'h5;
    meas = 1;
    w_first_cycle = 0;
    add_write(x);
    drain();
    meas = 0;
    $display("axis: 256-beat TCM write: %0d cycles from first W to B, %s",
             b_cycle - w_first_cycle + 1, $sformatf("B %0d cycles after the last TCM grant",
                                                    b_cycle - last_tw_grant));
    if (b_cycle != last_tw_grant + 3) fail("B not three cycles after the last beat's TCM grant");
  endtask

  initial begin
    rst_n = 0;
    engine_pause = 1;
    boot_hold = 0;
    boot_rel_model = 0;
    boot_chk = 1;
    meas = 0;
    w_lead = 1;
    g_lat_max = 3;
    local_ok = 1;
    aw = '0;
    w = '0;
    ar = '0;
    b_ready = 0;
    r_ready = 0;
    t_ready = '0;
    g_ready = '0;
    t_rsp = '0;
    g_rsp = '0;
    t_rsp_valid = '0;
    g_rsp_valid = '0;
    n_wb = 0;
    n_rb = 0;
    n_ev_cause = '{default: 0};
    n_ev_lost = 0;
    r_logged = 0;
    for (int i = 0; i < 4; i++) n_resp[i] = 0;
    clear_expect();
    repeat (3) @(negedge clk);
    rst_n = 1;
    #1;
    engine_pause = 0;
    phase_boot();
    phase_errors();
    phase_throughput();
    phase_random(1500, 16);
    phase_random(200, 64);
    // Back-pressure on B and R.
    set_rates(100, 10, 100);
    phase_random(200, 16, 1);
    // Reset under traffic, then traffic again (BOOT_CTRL back to 0).
    for (int i = 0; i < 12; i++) begin
      if (($urandom % 2) == 0) add_write(gen_burst(1, 16));
      else add_read(gen_burst(0, 16));
    end
    repeat (40) step();
    do_reset();
    phase_random(600, 16);
    phase_boot();
    $display("axis: %0d write bursts, %0d read beats; OKAY %0d SLVERR %0d DECERR %0d", n_wb, n_rb,
             n_resp[0], n_resp[2], n_resp[3]);
    $display("axis: events TCM error %0d, poison %0d, register %0d, own block %0d; %s %0d",
             n_ev_cause[1], n_ev_cause[2], n_ev_cause[3], n_ev_cause[4],
             "drains with dropped events", n_ev_lost);
    $display("TEST PASSED");
    $finish;
  end

endmodule
