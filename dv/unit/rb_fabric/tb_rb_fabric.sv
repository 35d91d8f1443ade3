// tb_rb_fabric: unit test of idscp_rb_fabric against a reference decode written from the register
// bus chapter. Six requesters (cc, ccp, cmp, extw, extr, dbg) send random requests to every block,
// to the holes of both segments and to addresses outside them, with random valid timing and a
// random master field (denial follows the port). Eleven responder models accept at random (also
// while busy, to catch a second outstanding request) and answer after 1..5 cycles with a response
// computed from the request. Checks:
//   decode and denial (holes, private from cc/cmp, shared from ccp, private writes from ext/dbg),
//   denied requests answered at t+1 with error and rdata 0, no block access;
//   forwarded requests unchanged, to the right block, held stable until ready, at most one
//   outstanding per block; one request in the fabric per requester;
//   exactly one response per accepted request with the block's answer;
//   round-robin per block (no requester served twice at a block while another waits for it);
//   latency t+1 / t+3 with a block that accepts at once and answers in the next cycle.
`include "idscp_tb_cfg.svh"

module tb_rb_fabric;

  import idscp_pkg::*;

  localparam idscp_cfg_pkg::cfg_t Cfg = `IDSCP_TB_CFG;
  localparam int NM = 6;
  localparam int NB = 11;
  localparam int M_CC = 0;
  localparam int M_CCP = 1;
  localparam int M_CMP = 2;
  localparam int M_EXTW = 3;
  localparam int M_EXTR = 4;
  localparam int M_DBG = 5;
  localparam int unsigned MaxCycles = 200_000;

  logic clk;
  logic rst_n;
  int unsigned cycle;

  logic [NM-1:0] m_valid;
  logic [NM-1:0] m_ready;
  rb_req_t [NM-1:0] m_req;
  logic [NM-1:0] m_rsp_valid;
  rb_rsp_t [NM-1:0] m_rsp;
  logic [NB-1:0] s_valid;
  logic [NB-1:0] s_ready;
  rb_req_t [NB-1:0] s_req;
  logic [NB-1:0] s_rsp_valid;
  rb_rsp_t [NB-1:0] s_rsp;

  idscp_rb_fabric #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .cc_req_valid_i       (m_valid[M_CC]),
      .cc_req_ready_o       (m_ready[M_CC]),
      .cc_req_i             (m_req[M_CC]),
      .cc_rsp_valid_o       (m_rsp_valid[M_CC]),
      .cc_rsp_o             (m_rsp[M_CC]),
      .ccp_req_valid_i      (m_valid[M_CCP]),
      .ccp_req_ready_o      (m_ready[M_CCP]),
      .ccp_req_i            (m_req[M_CCP]),
      .ccp_rsp_valid_o      (m_rsp_valid[M_CCP]),
      .ccp_rsp_o            (m_rsp[M_CCP]),
      .cmp_req_valid_i      (m_valid[M_CMP]),
      .cmp_req_ready_o      (m_ready[M_CMP]),
      .cmp_req_i            (m_req[M_CMP]),
      .cmp_rsp_valid_o      (m_rsp_valid[M_CMP]),
      .cmp_rsp_o            (m_rsp[M_CMP]),
      .extw_req_valid_i     (m_valid[M_EXTW]),
      .extw_req_ready_o     (m_ready[M_EXTW]),
      .extw_req_i           (m_req[M_EXTW]),
      .extw_rsp_valid_o     (m_rsp_valid[M_EXTW]),
      .extw_rsp_o           (m_rsp[M_EXTW]),
      .extr_req_valid_i     (m_valid[M_EXTR]),
      .extr_req_ready_o     (m_ready[M_EXTR]),
      .extr_req_i           (m_req[M_EXTR]),
      .extr_rsp_valid_o     (m_rsp_valid[M_EXTR]),
      .extr_rsp_o           (m_rsp[M_EXTR]),
      .dbg_req_valid_i      (m_valid[M_DBG]),
      .dbg_req_ready_o      (m_ready[M_DBG]),
      .dbg_req_i            (m_req[M_DBG]),
      .dbg_rsp_valid_o      (m_rsp_valid[M_DBG]),
      .dbg_rsp_o            (m_rsp[M_DBG]),
      .intc_req_valid_o     (s_valid[0]),
      .intc_req_ready_i     (s_ready[0]),
      .intc_req_o           (s_req[0]),
      .intc_rsp_valid_i     (s_rsp_valid[0]),
      .intc_rsp_i           (s_rsp[0]),
      .timer_req_valid_o    (s_valid[1]),
      .timer_req_ready_i    (s_ready[1]),
      .timer_req_o          (s_req[1]),
      .timer_rsp_valid_i    (s_rsp_valid[1]),
      .timer_rsp_i          (s_rsp[1]),
      .emu_req_valid_o      (s_valid[2]),
      .emu_req_ready_i      (s_ready[2]),
      .emu_req_o            (s_req[2]),
      .emu_rsp_valid_i      (s_rsp_valid[2]),
      .emu_rsp_i            (s_rsp[2]),
      .status_req_valid_o   (s_valid[3]),
      .status_req_ready_i   (s_ready[3]),
      .status_req_o         (s_req[3]),
      .status_rsp_valid_i   (s_rsp_valid[3]),
      .status_rsp_i         (s_rsp[3]),
      .heartbeat_req_valid_o(s_valid[4]),
      .heartbeat_req_ready_i(s_ready[4]),
      .heartbeat_req_o      (s_req[4]),
      .heartbeat_rsp_valid_i(s_rsp_valid[4]),
      .heartbeat_rsp_i      (s_rsp[4]),
      .runctl_req_valid_o   (s_valid[5]),
      .runctl_req_ready_i   (s_ready[5]),
      .runctl_req_o         (s_req[5]),
      .runctl_rsp_valid_i   (s_rsp_valid[5]),
      .runctl_rsp_i         (s_rsp[5]),
      .wdt_req_valid_o      (s_valid[6]),
      .wdt_req_ready_i      (s_ready[6]),
      .wdt_req_o            (s_req[6]),
      .wdt_rsp_valid_i      (s_rsp_valid[6]),
      .wdt_rsp_i            (s_rsp[6]),
      .ctq_req_valid_o      (s_valid[7]),
      .ctq_req_ready_i      (s_ready[7]),
      .ctq_req_o            (s_req[7]),
      .ctq_rsp_valid_i      (s_rsp_valid[7]),
      .ctq_rsp_i            (s_rsp[7]),
      .tcmcfg_req_valid_o   (s_valid[8]),
      .tcmcfg_req_ready_i   (s_ready[8]),
      .tcmcfg_req_o         (s_req[8]),
      .tcmcfg_rsp_valid_i   (s_rsp_valid[8]),
      .tcmcfg_rsp_i         (s_rsp[8]),
      .segment_req_valid_o  (s_valid[9]),
      .segment_req_ready_i  (s_ready[9]),
      .segment_req_o        (s_req[9]),
      .segment_rsp_valid_i  (s_rsp_valid[9]),
      .segment_rsp_i        (s_rsp[9]),
      .inject_req_valid_o   (s_valid[10]),
      .inject_req_ready_i   (s_ready[10]),
      .inject_req_o         (s_req[10]),
      .inject_rsp_valid_i   (s_rsp_valid[10]),
      .inject_rsp_i         (s_rsp[10])
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  function automatic void fail(input string msg);
    $display("TEST FAILED: %s (cycle %0d)", msg, cycle);
    $fatal(1, "tb_rb_fabric: %s", msg);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) fail("watchdog: cycle limit reached");
  end

  // Block bases in responder order.
  function automatic addr_t block_base(input int b);
    case (b)
      0: return idscp_regmap_pkg::IntcBase;
      1: return idscp_regmap_pkg::TimerBase;
      2: return idscp_regmap_pkg::EmuBase;
      3: return idscp_regmap_pkg::StatusBase;
      4: return idscp_regmap_pkg::HeartbeatBase;
      5: return idscp_regmap_pkg::RunctlBase;
      6: return idscp_regmap_pkg::WdtBase;
      7: return idscp_regmap_pkg::CtqBase;
      8: return idscp_regmap_pkg::TcmCfgBase;
      9: return idscp_regmap_pkg::SegmentBase;
      default: return idscp_regmap_pkg::InjectBase;
    endcase
  endfunction

  // Reference decode: block index, or -1 when the fabric answers the error itself.
  function automatic int ref_decode(input int m, input rb_req_t r);
    bit shared;
    bit priv;
    int blk;
    shared = (r.addr[31:16] == SharedRegBase[31:16]);
    priv = (r.addr[31:16] == PrivRegBase[31:16]);
    blk = -1;
    if (shared && (r.addr[15:12] <= 4)) blk = int'(r.addr[15:12]);
    if (priv && (r.addr[15:12] <= 5)) blk = 5 + int'(r.addr[15:12]);
    if (priv && ((m == M_CC) || (m == M_CMP))) blk = -1;
    if (shared && (m == M_CCP)) blk = -1;
    if (priv && r.write && ((m == M_EXTW) || (m == M_EXTR) || (m == M_DBG))) blk = -1;
    return blk;
  endfunction

  // Answer of block b to a request (the bench's responder function).
  function automatic rb_rsp_t answer(input int b, input rb_req_t r);
    rb_rsp_t a;
    a.rdata = r.addr ^ {r.wdata[15:0], r.wdata[31:16]} ^ 32'(b * 32'h0101_0101) ^
        {27'h0, r.write, r.strb};
    a.error = ^{r.addr[11:2], r.wdata[3:0], r.hart};
    return a;
  endfunction

  // Requester state.
  bit have[NM];
  rb_req_t cur[NM];
  int unsigned rate[NM];
  bit busy[NM];  // accepted, response not yet seen
  rb_req_t out_req[NM];
  int out_blk[NM];
  int unsigned out_t[NM];
  bit out_fwd[NM];  // the block has accepted it
  bit out_ans[NM];  // the block has answered
  rb_rsp_t out_exp[NM];
  int unsigned out_ans_t[NM];
  int unsigned wait_c[NM];
  int unsigned max_wait;
  int unsigned serial;
  int unsigned n_req[NM];
  int unsigned n_deny;
  int unsigned n_fwd[NB];
  int unsigned gnt_since[NM][NM];  // grants of m's target block to k while m waits for it
  int wait_blk[NM];
  bit fast;  // directed latency mode
  int force_blk;  // all requests (but ccp's) to this block

  // Responder state.
  bit s_busy[NB];
  int s_owner[NB];
  int unsigned s_due[NB];
  rb_rsp_t s_ans[NB];
  bit s_prev_v[NB];
  rb_req_t s_prev_req[NB];
  int unsigned s_rdy_rate;

  function automatic rb_req_t gen(input int m);
    rb_req_t r;
    int k;
    r.master = rb_master_e'($urandom % 4);
    r.hart   = hart_id_t'($urandom);
    r.write  = $urandom % 2;
    r.strb   = r.write ? 4'($urandom) : 4'hF;
    serial++;
    r.wdata = serial;
    k = $urandom % 100;
    if (k < 70) r.addr = block_base($urandom % NB) + ((($urandom % 1024)) << 2);
    else if (k < 80) r.addr = SharedRegBase + 32'h5000 + (($urandom % 32'h2C00) << 2);
    else if (k < 90) r.addr = PrivRegBase + 32'h6000 + (($urandom % 32'h2800) << 2);
    else begin
      case ($urandom % 4)
        0: r.addr = AxisRegBase + (($urandom % 1024) << 2);
        1: r.addr = DtcmBase + (($urandom % 1024) << 2);
        2: r.addr = 32'h8000_0000 + $urandom % 4096;
        default: r.addr = SharedRegBase - 4;
      endcase
    end
    if ((force_blk >= 0) && (m != M_CCP)) r.addr = block_base(force_blk) + (r.addr & 32'hFFC);
    return r;
  endfunction

  task automatic reset_state();
    for (int m = 0; m < NM; m++) begin
      have[m] = 0;
      busy[m] = 0;
      wait_c[m] = 0;
      wait_blk[m] = -1;
      for (int k = 0; k < NM; k++) gnt_since[m][k] = 0;
    end
    for (int b = 0; b < NB; b++) begin
      s_busy[b]   = 0;
      s_prev_v[b] = 0;
    end
    m_valid = '0;
    s_ready = '0;
    s_rsp_valid = '0;
  endtask

  task automatic step(input bit gen_new);
    logic [NM-1:0] acc;
    logic [NB-1:0] s_acc;
    @(negedge clk);
    // Requesters.
    for (int m = 0; m < NM; m++) begin
      if (!have[m] && gen_new && (($urandom % 100) < rate[m])) begin
        cur[m]  = gen(m);
        have[m] = 1;
      end
      m_valid[m] = have[m];
      m_req[m]   = have[m] ? cur[m] : rb_req_t'({$urandom, $urandom, $urandom});
    end
    // Responders: answer when due, accept at random (also while busy).
    for (int b = 0; b < NB; b++) begin
      s_rsp_valid[b] = s_busy[b] && (cycle >= s_due[b]);
      s_rsp[b] = s_rsp_valid[b] ? s_ans[b] : rb_rsp_t'({$urandom, $urandom});
      s_ready[b] = fast ? 1'b1 : (($urandom % 100) < s_rdy_rate);
    end
    #1;
    acc   = m_valid & m_ready;
    s_acc = s_valid & s_ready;
    // ---- responder side
    for (int b = 0; b < NB; b++) begin
      if (s_prev_v[b] && !(s_valid[b] && (s_req[b] == s_prev_req[b])))
        fail($sformatf("block %0d: request dropped or changed before ready", b));
      s_prev_v[b]   = s_valid[b] && !s_ready[b];
      s_prev_req[b] = s_req[b];
      if (s_rsp_valid[b]) begin
        int o;
        o = s_owner[b];
        out_ans[o] = 1;
        out_ans_t[o] = cycle;
        s_busy[b] = 0;
      end
      if (s_acc[b]) begin
        int o;
        if (s_busy[b] && !s_rsp_valid[b])
          fail($sformatf("block %0d: second outstanding request", b));
        if (s_busy[b] && s_rsp_valid[b]) begin
          // Accepting a new request in the cycle of the answer is allowed by the interface.
        end
        o = -1;
        for (int m = 0; m < NM; m++) begin
          if (busy[m] && !out_fwd[m] && (out_req[m] == s_req[b])) o = m;
        end
        if (o < 0)
          fail($sformatf("block %0d: request %p matches no outstanding request", b, s_req[b]));
        if (out_blk[o] != b)
          fail($sformatf("requester %0d: routed to block %0d, expected %0d", o, b, out_blk[o]));
        out_fwd[o] = 1;
        out_exp[o] = answer(b, s_req[b]);
        s_busy[b]  = 1;
        s_owner[b] = o;
        s_due[b]   = cycle + (fast ? 1 : $urandom_range(1, 5));
        s_ans[b]   = out_exp[o];
        n_fwd[b]++;
        if (fast && (cycle != out_t[o] + 1)) fail("block request not at t+1");
        // Round robin: count the grants of this block while others wait for it.
        for (int w = 0; w < NM; w++) begin
          if ((w != o) && (wait_blk[w] == b)) begin
            gnt_since[w][o]++;
            if (gnt_since[w][o] > 1)
              fail($sformatf("block %0d: requester %0d served twice while %0d waits", b, o, w));
          end
        end
      end
    end
    // ---- requester side: responses
    for (int m = 0; m < NM; m++) begin
      if (m_rsp_valid[m]) begin
        if (!busy[m]) fail($sformatf("requester %0d: response without request", m));
        if (out_blk[m] < 0) begin
          if (cycle != out_t[m] + 1) fail($sformatf("requester %0d: denial not at t+1", m));
          if (!m_rsp[m].error || (m_rsp[m].rdata != 0))
            fail($sformatf("requester %0d: denial answer %p", m, m_rsp[m]));
        end else begin
          if (!out_ans[m] || (cycle <= out_ans_t[m]))
            fail($sformatf("requester %0d: response before the block answered", m));
          if (m_rsp[m] != out_exp[m])
            fail($sformatf("requester %0d: response %p, expected %p", m, m_rsp[m], out_exp[m]));
          if (fast && (cycle != out_t[m] + 3)) fail("response not at t+3");
        end
        busy[m] = 0;
      end
      if (acc[m]) begin
        if (busy[m])
          fail($sformatf("requester %0d: second request accepted while one is in the fabric", m));
        busy[m] = 1;
        out_req[m] = cur[m];
        out_blk[m] = ref_decode(m, cur[m]);
        out_t[m] = cycle;
        out_fwd[m] = 0;
        out_ans[m] = 0;
        have[m] = 0;
        n_req[m]++;
        if (out_blk[m] < 0) n_deny++;
        wait_c[m]   = 0;
        wait_blk[m] = -1;
        for (int k = 0; k < NM; k++) gnt_since[m][k] = 0;
      end else if (have[m]) begin
        wait_c[m]++;
        if (wait_c[m] > max_wait) max_wait = wait_c[m];
        if (!busy[m]) wait_blk[m] = ref_decode(m, cur[m]);
      end
    end
  endtask

  task automatic drain();
    int unsigned n;
    bit any;
    n = 0;
    do begin
      step(0);
      any = 0;
      for (int m = 0; m < NM; m++) any |= have[m] || busy[m];
      n++;
      if (n > 5000) fail("drain: requests not completed");
    end while (any);
  endtask

  // Directed latency: one request at a time, blocks ready at once and answering next cycle.
  task automatic phase_latency();
    fast = 1;
    for (int m = 0; m < NM; m++) begin
      for (int b = 0; b < NB; b++) begin
        cur[m] = gen(m);
        cur[m].addr = block_base(b) + 32'h10;
        cur[m].write = 0;
        have[m] = 1;
        drain();
      end
      cur[m] = gen(m);
      cur[m].addr = SharedRegBase + 32'h8000;
      have[m] = 1;
      drain();
      // Back-to-back: the next request may be issued in the cycle of the response.
      cur[m] = gen(m);
      cur[m].addr = block_base(2);
      cur[m].write = 0;
      have[m] = 1;
      drain();
    end
    fast = 0;
  endtask

  initial begin
    rst_n = 0;
    fast = 0;
    force_blk = -1;
    serial = 0;
    max_wait = 0;
    n_deny = 0;
    s_rdy_rate = 60;
    for (int m = 0; m < NM; m++) begin
      rate[m]  = 50;
      n_req[m] = 0;
    end
    for (int b = 0; b < NB; b++) n_fwd[b] = 0;
    reset_state();
    m_req = '0;
    s_rsp = '0;
    repeat (3) @(negedge clk);
    rst_n = 1;
    phase_latency();
    for (int ph = 0; ph < 10; ph++) begin
      for (int m = 0; m < NM; m++) rate[m] = $urandom_range(30, 100);
      s_rdy_rate = $urandom_range(20, 100);
      repeat (3000) step(1);
      if (ph == 5) begin
        // Reset under traffic: everything is dropped, no response after the reset.
        #2;
        rst_n = 0;
        reset_state();
        repeat (2) begin
          @(negedge clk);
          #1;
          if ((m_rsp_valid != 0) || (s_valid != 0)) fail("outputs active during reset");
        end
        @(negedge clk);
        rst_n = 1;
      end
    end
    drain();
    // All requesters on one block, responders slow: round robin under constant pressure.
    for (int m = 0; m < NM; m++) rate[m] = 100;
    s_rdy_rate = 30;
    force_blk  = 1;
    repeat (2000) step(1);
    force_blk = -1;
    drain();
    $display("rb_fabric: requests cc %0d ccp %0d cmp %0d extw %0d extr %0d dbg %0d, denied %0d",
             n_req[0], n_req[1], n_req[2], n_req[3], n_req[4], n_req[5], n_deny);
    $display("rb_fabric: forwarded per block %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
             n_fwd[0], n_fwd[1], n_fwd[2], n_fwd[3], n_fwd[4], n_fwd[5], n_fwd[6], n_fwd[7],
             n_fwd[8], n_fwd[9], n_fwd[10]);
    $display("rb_fabric: worst requester wait %0d cycles", max_wait);
    $display("TEST PASSED");
    $finish;
  end

endmodule
