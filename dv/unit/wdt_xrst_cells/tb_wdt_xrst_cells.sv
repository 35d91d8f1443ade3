// tb_wdt_xrst_cells: a reset of one domain alone while a word crosses one of the watchdog's
// handshake cells (idscp_wdt_top), written from the watchdog chapter (domain crossings, crossing
// resets, core-domain and always-on-domain reset alone, voter events), the handshake cell's
// header (rtl/common/idscp_cdc_handshake.sv) and the watchdog table of the register chapter.
// clk_core 2.5 ns, clk_aon 10 ns at two phases; each reset is asserted asynchronously and
// released at a falling edge of its own clock after 1 to 40 clk_core cycles (rst_core_ni) or 1 to
// 8 clk_aon cycles (rst_aon_ni): a pulse of one rising edge included. rst_aon_ni is asserted
// alone here (the chapter defines that case; in the product it comes only at power-on).
// Phases, each with rst_core_ni alone and with rst_aon_ni alone (the reset falls d ns after the
// time named, d = 0.1 ns and up in steps of 0.5 ns over the crossing's window):
// * read: a read of STAGE1 is accepted at each of the four clk_core edges of a clk_aon period;
//   d up to 59.6 ns after the acceptance (the access and read-data cells, u_cdc_acc and
//   u_cdc_rdata, up to the response);
// * write (rst_aon_ni): a write of STAGE1 (random data and strobes), the same sweep;
// * power-on (both resets together, rst_aon_ni released first): the read, d in steps of 2 ns;
// * event: stage-1 expiry of the monitored harts (random non-empty MONITOR), with or without a
//   stage-2 expiry at the same edge; d up to 99.6 ns after the event cell (u_cdc_evt) accepted
//   the event word (one round trip of the cell);
// * heartbeat: hb_set_i of random harts at one of the four clk_core edges of a clk_aon period
//   (rotating); d up to 99.6 ns after the heartbeat cell (u_cdc_hb) accepted the word;
// * voter event: one copy of an always-on register (STAGE2) flipped for half a clk_aon cycle;
//   d up to 99.6 ns after the voter-event cell (u_cdc_verr) accepted the transfer.
// Checks:
// * Probes on the ports of the five cells: at each destination edge with dst_valid_o and
//   dst_ready_i the word dst_data_o equals the last word the source accepted (src_valid_i and
//   src_ready_o at a source edge, src_data_i) and not yet taken: a word that was not accepted,
//   that differs in any bit, or a second take is a mismatch. A word whose two sides were in
//   reset at the same time can no longer be taken (no cell carries a word across a reset). No
//   source offers a word while its side of the cell is in reset. The two crossing resets
//   overlap (once one is asserted, the other is asserted before the first is released), and
//   the clk_core side is released after the clk_aon side.
// * WDT block port: no response without an accepted request (a core reset discards the
//   outstanding one: no response for it); an access outstanding at a reset of rst_aon_ni alone
//   gets exactly one response: its normal one (a read: the register's value at the read, a
//   write: rdata 0) or error with rdata 0; a response before the reset is the normal one.
// * After the reset (the unit recovers): the first access is accepted within 400 clk_core cycles
//   and every response comes within 100 cycles of its acceptance; reads return the registers'
//   values: after rst_core_ni the values before the reset (STAGE2 read first: a stale STAGE1
//   word differs from it in every byte), with STATUS and RESET_CAUSE holding the expiries (and
//   COUNT 1 after a stage-2 request); after rst_aon_ni (and power-on) the reset values. FLAGS:
//   after rst_core_ni the harts whose heartbeat word the always-on side took (probe), after
//   rst_aon_ni the harts whose heartbeat was still in flight (the cell not yet free again) when
//   the clk_core side entered reset, sent again, and no other flag.
// * err_o: every event (ERR_SRC_WDT, stage 2 SEV_FATAL hart 0, stage 1 SEV_UNCORRECTED hart h,
//   addr and syndrome 0) belongs to a bit of an event word that the clk_core side took, at most
//   once; every taken bit leaves err_o unless rst_core_ni falls before it does.
// * voter_err_o: every event (ERR_SRC_WDT_VOTER, SEV_CORRECTED) belongs to a transfer that the
//   clk_core side took, one each; every taken transfer gives its event unless rst_core_ni falls
//   before it does; no voter event outside these (a reset makes no disagreement).
// * reset_req_o is low at the end of every case.
`include "idscp_tb_cfg.svh"

module tb_wdt_xrst_cells;

  import idscp_pkg::*;
  import idscp_regmap_pkg::*;

  localparam idscp_cfg_pkg::cfg_t Cfg = `IDSCP_TB_CFG;
  localparam int N = Cfg.num_cmp_harts;
  localparam real CoreNs = 2.5;
  localparam real AonNs = 10.0;
  // Cell words (chapter, domain crossings): access {write, register index, strobes, wdata}, read
  // data, heartbeat requests (bit h - 1: hart h), events (bit 0 stage 2, bit h stage 1 of hart h),
  // voter-event transfer.
  localparam int AccW = 1 + 3 + 4 + 32;
  localparam int WordW = 32;
  localparam int MaxReports = 6;
  localparam longint unsigned MaxCoreCycles = 6_000_000;
  localparam int ReadyBound = 400;  // clk_core cycles to ready
  localparam int RspBound = 100;  // clk_core cycles from acceptance to the response
  localparam int WaitBound = 200;  // clk_core cycles to a source's acceptance in a case
  localparam int NumEdges = 4;  // clk_core edges per clk_aon period
  localparam int NumAonPhases = 2;
  localparam real DelayFirst = 0.1;
  localparam real DelayStep = 0.5;
  localparam int NumAccDelays = 120;  // 0.1 .. 59.6 ns
  localparam int NumCellDelays = 200;  // 0.1 .. 99.6 ns
  localparam int PowerOnStride = 4;  // power-on reset: every 2 ns
  localparam int EvtLimit = 3;  // STAGE1 (and STAGE2) of the event phase, clk_aon cycles
  localparam logic [31:0] FarLimit = 32'h4000_0000;  // never reached in the test
  // Register chapter: reset values.
  localparam logic [31:0] Stage1Reset = 32'h0000_FFFF;
  localparam logic [31:0] Stage2Reset = 32'h000F_FFFF;
  localparam int StatusStage2 = 31;
  localparam int CauseStage2 = 31;
  localparam int CauseCountLsb = 16;

  typedef enum int {
    RstCore,
    RstAon,
    RstBoth   // power-on: both together, rst_aon_ni released first
  } rst_kind_e;

  logic clk_core;
  logic clk_aon;
  logic rst_core_n;
  logic rst_aon_n;
  logic rb_valid;
  logic rb_ready;
  rb_req_t rb_req;
  logic rb_rsp_valid;
  rb_rsp_t rb_rsp;
  logic hb_ready;
  logic hb_rsp_valid;
  rb_rsp_t hb_rsp;
  logic [N-1:0] hb_set;
  logic [N-1:0] timeout_irq;
  logic reset_req;
  err_event_t err;
  err_event_t verr;

  idscp_wdt_top #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_core_i    (clk_core),
      .rst_core_ni   (rst_core_n),
      .clk_aon_i     (clk_aon),
      .rst_aon_ni    (rst_aon_n),
      .test_en_i     (1'b0),
      .rb_req_valid_i(rb_valid),
      .rb_req_ready_o(rb_ready),
      .rb_req_i      (rb_req),
      .rb_rsp_valid_o(rb_rsp_valid),
      .rb_rsp_o      (rb_rsp),
      .hb_req_valid_i(1'b0),
      .hb_req_ready_o(hb_ready),
      .hb_req_i      ('0),
      .hb_rsp_valid_o(hb_rsp_valid),
      .hb_rsp_o      (hb_rsp),
      .hb_set_i      (hb_set),
      .timeout_irq_o (timeout_irq),
      .reset_req_o   (reset_req),
      .err_o         (err),
      .voter_err_o   (verr)
  );

  // ------------------------------- clocks -------------------------------------------------
  real aon_skew;  // one-off delay of the next clk_aon half period: a new phase
  initial begin
    clk_core = 1'b0;
    forever #(CoreNs / 2.0) clk_core = ~clk_core;
  end
  initial begin
    aon_skew = 0.0;
    clk_aon  = 1'b0;
    #3.0;
    forever begin
      #(AonNs / 2.0 + aon_skew);
      aon_skew = 0.0;
      clk_aon  = ~clk_aon;
    end
  end

  // ------------------------------- reporting ----------------------------------------------
  int unsigned n_errors;
  int unsigned n_checks;
  int unsigned cat_n[string];
  string tag;  // the current case
  bit mon_on;  // checks of the monitors on (after power-on)

  function automatic void chk(input bit ok, input string what, input string detail);
    n_checks++;
    if (ok) return;
    n_errors++;
    if (!cat_n.exists(what)) cat_n[what] = 0;
    cat_n[what]++;
    if (cat_n[what] <= MaxReports)
      $display("MISMATCH %0t [%s] %s: %s", $realtime, what, tag, detail);
  endfunction

  longint unsigned core_cycles;
  always @(posedge clk_core) begin
    core_cycles++;
    if (core_cycles > MaxCoreCycles) begin
      $display("TEST FAILED: watchdog: %0d clk_core cycles", MaxCoreCycles);
      $fatal(1, "tb_wdt_xrst_cells: watchdog");
    end
  end

  // ------------------------------- probes of the handshake cells -------------------------
  // P: prefix of the probe's variables, CELL: the cell instance in u_dut, W: its word width,
  // SCLK and DCLK: its source and destination clocks. The probe reads the cell's ports at the
  // clock edges (the values before the edge): src_valid_i, src_ready_o, src_data_i,
  // src_rst_ni at the source; dst_valid_o, dst_ready_i, dst_data_o, dst_rst_ni at the
  // destination. P_busy: the source accepted a word and its port is not ready again (the
  // handshake of the word is not complete); P_busy_at_rst: P_busy when the source side last
  // entered reset.
  `define XRST_PROBE(P, CELL, W, SCLK, DCLK, NAME) \
  logic [W-1:0] P``_pend; \
  bit P``_pend_v; \
  int unsigned P``_n_acc; \
  int unsigned P``_n_take; \
  realtime P``_t_acc; \
  logic [W-1:0] P``_acc_word; \
  bit P``_busy; \
  bit P``_busy_at_rst; \
  always @(posedge SCLK) begin \
    if (u_dut.CELL.src_rst_ni !== 1'b1) begin \
      if (mon_on) \
        chk(u_dut.CELL.src_valid_i !== 1'b1, "no word offered while the source side is in reset", \
            NAME); \
      P``_busy = 1'b0; \
    end else if (u_dut.CELL.src_valid_i === 1'b1 && u_dut.CELL.src_ready_o === 1'b1) begin \
      P``_pend = u_dut.CELL.src_data_i; \
      P``_pend_v = 1'b1; \
      P``_acc_word = u_dut.CELL.src_data_i; \
      P``_t_acc = $realtime; \
      P``_busy = 1'b1; \
      P``_n_acc++; \
    end else if (u_dut.CELL.src_ready_o === 1'b1) begin \
      P``_busy = 1'b0; \
    end \
  end \
  always @(posedge DCLK) begin \
    if (u_dut.CELL.dst_rst_ni === 1'b1 && u_dut.CELL.dst_valid_o === 1'b1 && \
        u_dut.CELL.dst_ready_i === 1'b1) begin \
      chk(P``_pend_v && (u_dut.CELL.dst_data_o === P``_pend), \
          {"destination takes the word its source accepted, once: ", NAME}, $sformatf( \
          "%s: destination took 0x%0h, accepted and not taken: %s", NAME, \
          u_dut.CELL.dst_data_o, P``_pend_v ? $sformatf("0x%0h", P``_pend) : "none")); \
      P``_pend_v = 1'b0; \
      P``_n_take++; \
      P``_took(u_dut.CELL.dst_data_o); \
    end \
  end \
  always @(negedge u_dut.CELL.src_rst_ni) P``_busy_at_rst = P``_busy; \
  always @(u_dut.CELL.src_rst_ni or u_dut.CELL.dst_rst_ni) begin \
    if (u_dut.CELL.src_rst_ni !== 1'b1 && u_dut.CELL.dst_rst_ni !== 1'b1) P``_pend_v = 1'b0; \
  end

  // What the bench does with a taken word (model of the destination), per cell.
  logic [N:0] evt_owed;  // event bits taken by the clk_core side, not yet on err_o
  int unsigned verr_owed;  // voter transfers taken by the clk_core side, not yet on voter_err_o
  logic [N-1:0] hb_taken;  // heartbeat bits the always-on side took in the case
  int unsigned n_evt_bits_taken;
  int unsigned n_verr_taken;

  function automatic void p_acc_took(input logic [AccW-1:0] w);
  endfunction
  function automatic void p_rd_took(input logic [WordW-1:0] w);
  endfunction
  function automatic void p_hb_took(input logic [N-1:0] w);
    hb_taken |= w;
  endfunction
  function automatic void p_evt_took(input logic [N:0] w);
    evt_owed |= w;
    for (int b = 0; b <= N; b++) if (w[b]) n_evt_bits_taken++;
  endfunction
  function automatic void p_verr_took(input logic [0:0] w);
    verr_owed++;
    n_verr_taken++;
  endfunction

  `XRST_PROBE(p_acc, u_cdc_acc, AccW, clk_core, clk_aon, "access cell")
  `XRST_PROBE(p_rd, u_cdc_rdata, WordW, clk_aon, clk_core, "read-data cell")
  `XRST_PROBE(p_hb, u_cdc_hb, N, clk_core, clk_aon, "heartbeat cell")
  `XRST_PROBE(p_evt, u_cdc_evt, N + 1, clk_aon, clk_core, "event cell")
  `XRST_PROBE(p_verr, u_cdc_verr, 1, clk_aon, clk_core, "voter-event cell")

  // Crossing resets of the cells (chapter, crossing resets): the clk_core side of every cell is
  // xrst_core_n (the access cell's src_rst_ni), the clk_aon side xrst_aon_n (its dst_rst_ni).
  wire xrst_core_n = u_dut.u_cdc_acc.src_rst_ni;
  wire xrst_aon_n = u_dut.u_cdc_acc.dst_rst_ni;
  bit core_first;  // xrst_core_n asserted, xrst_aon_n not yet
  bit aon_first;  // xrst_aon_n asserted, xrst_core_n not yet
  realtime t_xrst_core_fall;
  always @(negedge xrst_core_n) begin
    t_xrst_core_fall = $realtime;
    if (xrst_aon_n === 1'b1) core_first = 1'b1;
    aon_first = 1'b0;
  end
  always @(negedge xrst_aon_n) begin
    if (xrst_core_n === 1'b1) aon_first = 1'b1;
    core_first = 1'b0;
  end
  always @(posedge xrst_core_n) begin
    if (mon_on) begin
      chk(!core_first, "crossing resets overlap",
          "xrst_core_n released before xrst_aon_n was asserted");
      chk(xrst_aon_n === 1'b1, "clk_core side of the cells released after the clk_aon side",
          "xrst_core_n released while xrst_aon_n is low");
    end
    core_first = 1'b0;
  end
  always @(posedge xrst_aon_n) begin
    if (mon_on)
      chk(!aon_first, "crossing resets overlap",
          "xrst_aon_n released before xrst_core_n was asserted");
    aon_first = 1'b0;
  end

  // ------------------------------- WDT block port -----------------------------------------
  function automatic rb_req_t mk(input logic [11:0] off, input bit write, input logic [31:0] data,
                                 input logic [3:0] strb);
    rb_req_t r;
    r.master = RB_MST_CC;
    r.hart   = '0;
    r.addr   = WdtBase | {20'h0, off};
    r.write  = write;
    r.strb   = strb;
    r.wdata  = data;
    return r;
  endfunction

  int n_open;  // accepted accesses without a response
  int unsigned n_acc;
  int unsigned n_rsp;
  rb_rsp_t last_rsp;
  realtime t_last_rsp;
  always @(posedge clk_core) begin
    if (rst_core_n !== 1'b1) begin
      n_open = 0;
    end else begin
      if (rb_rsp_valid === 1'b1) begin
        if (mon_on)
          chk(n_open > 0, "response only for an accepted request", "response without a request");
        if (n_open > 0) n_open--;
        n_rsp++;
        last_rsp   = rb_rsp;
        t_last_rsp = $realtime;
      end
      if (rb_valid === 1'b1 && rb_ready === 1'b1) begin
        n_open++;
        n_acc++;
      end
    end
  end

  // Presents a request from the next falling clk_core edge until it is accepted and returns at
  // the accepting edge (t_acc); the valid drops at the next falling edge.
  task automatic present(input rb_req_t r, output realtime t_acc);
    int n;
    @(negedge clk_core);
    rb_valid = 1'b1;
    rb_req = r;
    n = 0;
    forever begin
      @(posedge clk_core);
      if (rb_ready === 1'b1) break;
      n++;
      if (n > ReadyBound) break;
    end
    t_acc = $realtime;
    chk(rb_ready === 1'b1, "rb_req_ready_o within its bound", $sformatf(
        "not ready within %0d clk_core cycles", ReadyBound));
    fork
      begin
        @(negedge clk_core);
        rb_valid = 1'b0;
        rb_req   = rb_req_t'({$urandom, $urandom, $urandom});
      end
    join_none
  endtask

  task automatic wait_rsp(input int unsigned n0, output bit got, output rb_rsp_t rsp);
    int n;
    n = 0;
    while (n_rsp == n0 && n < RspBound) begin
      @(posedge clk_core);
      n++;
    end
    #0.01;
    got = (n_rsp != n0);
    rsp = last_rsp;
  endtask

  task automatic wr(input logic [11:0] off, input logic [31:0] data, input logic [3:0] strb);
    realtime t;
    rb_rsp_t rsp;
    int unsigned n0;
    bit got;
    n0 = n_rsp;
    present(mk(off, 1'b1, data, strb), t);
    wait_rsp(n0, got, rsp);
    chk(got, "response within its bound", $sformatf("write of 0x%03h: no response", off));
    chk(rsp.error === 1'b0, "write answered without error", $sformatf("offset 0x%03h", off));
  endtask

  task automatic rd(input logic [11:0] off, output logic [31:0] v);
    realtime t;
    rb_rsp_t rsp;
    int unsigned n0;
    bit got;
    n0 = n_rsp;
    present(mk(off, 1'b0, 32'h0, 4'hF), t);
    wait_rsp(n0, got, rsp);
    chk(got, "response within its bound", $sformatf("read of 0x%03h: no response", off));
    chk(rsp.error === 1'b0, "read answered without error", $sformatf("offset 0x%03h", off));
    v = rsp.rdata;
  endtask

  task automatic read_check(input string reg_name, input logic [11:0] off, input logic [31:0] exp,
                            input string note);
    logic [31:0] v;
    rd(off, v);
    chk(v === exp, "registers after the reset", $sformatf(
        "%s 0x%08h, expected 0x%08h%s", reg_name, v, exp, note));
  endtask

  // ------------------------------- error events -------------------------------------------
  always @(posedge clk_core) begin
    if (rst_core_n !== 1'b1) begin
      evt_owed  = '0;
      verr_owed = 0;
    end else if (mon_on) begin
      if (err.valid === 1'b1) begin
        int b;
        bit fields_ok;
        b = (err.sev == SEV_FATAL) ? 0 : int'(err.hart);
        fields_ok = (err.src == ERR_SRC_WDT) && (err.addr == '0) && (err.syndrome == '0) &&
            ((err.sev == SEV_FATAL && err.hart == '0) ||
             (err.sev == SEV_UNCORRECTED && int'(err.hart) >= 1 && int'(err.hart) <= N));
        chk(fields_ok, "err_o event fields", $sformatf(
            "src %0d sev %0d hart %0d addr 0x%08h syndrome 0x%04h",
            err.src,
            err.sev,
            err.hart,
            err.addr,
            err.syndrome
            ));
        if (fields_ok) begin
          chk(evt_owed[b], "err_o event only for a taken event bit, once", $sformatf(
              "event of bit %0d (sev %0d, hart %0d), taken and not delivered: 0x%0h",
              b,
              err.sev,
              err.hart,
              evt_owed
              ));
          evt_owed[b] = 1'b0;
        end
      end
      if (verr.valid === 1'b1) begin
        chk(
            verr.src == ERR_SRC_WDT_VOTER && verr.sev == SEV_CORRECTED && verr.hart == '0 &&
                verr.addr == '0 && verr.syndrome == '0,
            "voter_err_o event fields", $sformatf(
            "src %0d sev %0d hart %0d", verr.src, verr.sev, verr.hart));
        chk(verr_owed > 0, "voter event only for a taken voter transfer, once",
            "voter event without a taken transfer");
        if (verr_owed > 0) verr_owed--;
      end
    end
  end

  // ------------------------------- model of the always-on registers -----------------------
  bit m_enable;
  logic [31:0] m_stage1;
  logic [31:0] m_stage2;
  logic [N:1] m_monitor;
  logic [N:1] m_flags;
  logic [31:0] m_status;
  logic [31:0] m_cause;

  function automatic void model_aon_reset();
    m_enable  = 1'b0;
    m_stage1  = Stage1Reset;
    m_stage2  = Stage2Reset;
    m_monitor = '0;
    m_flags   = '0;
    m_status  = '0;
    m_cause   = '0;
  endfunction

  // A limit value whose every byte lies in 0x10..0xEE and differs from the byte of avoid and of
  // both reset values (a stale or mixed word never reads as the expected one).
  function automatic logic [31:0] limit_value(input logic [31:0] avoid);
    logic [31:0] v;
    for (int b = 0; b < 4; b++) begin
      do
      v[8*b+:8] = 8'($urandom_range(8'hEE, 8'h10));
      while (v[8*b+:8] == avoid[8*b+:8] || v[8*b+:8] == Stage1Reset[8*b+:8] ||
             v[8*b+:8] == Stage2Reset[8*b+:8]);
    end
    return v;
  endfunction

  task automatic read_all(input string note);
    read_check("CTRL", WDT_CTRL, {31'h0, m_enable}, note);
    read_check("STAGE1", WDT_STAGE1, m_stage1, note);
    read_check("STAGE2", WDT_STAGE2, m_stage2, note);
    read_check("MONITOR", WDT_MONITOR, {{(31 - N) {1'b0}}, m_monitor, 1'b0}, note);
    read_check("FLAGS", WDT_FLAGS, {{(31 - N) {1'b0}}, m_flags, 1'b0}, note);
    read_check("STATUS", WDT_STATUS, m_status, note);
    read_check("RESET_CAUSE", WDT_RESET_CAUSE, m_cause, note);
  endtask

  // ------------------------------- resets -------------------------------------------------
  int unsigned n_core_edges;
  int unsigned n_aon_edges;
  always @(posedge clk_core) n_core_edges++;
  always @(posedge clk_aon) n_aon_edges++;
  int unsigned n_resets;

  // Asserts the reset of kind k now; holds it for hold rising edges of its clock and releases it
  // at the next falling edge.
  task automatic do_reset(input rst_kind_e k, input int hold);
    int unsigned e0;
    n_resets++;
    if (k == RstCore) begin
      rst_core_n = 1'b0;
      e0 = n_core_edges;
      while (n_core_edges < e0 + hold) @(posedge clk_core);
      @(negedge clk_core);
      rst_core_n = 1'b1;
    end else begin
      rst_aon_n = 1'b0;
      if (k == RstBoth) rst_core_n = 1'b0;
      e0 = n_aon_edges;
      while (n_aon_edges < e0 + hold) @(posedge clk_aon);
      @(negedge clk_aon);
      rst_aon_n = 1'b1;
      if (k == RstBoth) begin
        @(negedge clk_core);
        rst_core_n = 1'b1;
      end
      model_aon_reset();
    end
  endtask

  function automatic int hold_of(input rst_kind_e k, input int unsigned c);
    return (k == RstCore) ? 1 + int'((c * 7) % 40) : 1 + int'((c * 3) % 8);
  endfunction

  // Waits until time t (the time of a reset in a case); a time already past is a failure of the
  // bench's timing.
  task automatic wait_until(input realtime t);
    chk(t > $realtime, "bench: reset time after the current time", $sformatf(
        "reset time %0t, now %0t", t, $realtime));
    if (t > $realtime) #(t - $realtime);
  endtask

  function automatic string kind_str(input rst_kind_e k);
    case (k)
      RstCore: return "rst_core_ni";
      RstAon:  return "rst_aon_ni";
      default: return "rst_aon_ni and rst_core_ni";
    endcase
  endfunction

  // Waits (at most WaitBound clock edges) until the probe P has accepted a word since its count
  // was N0; returns just after the edge at which it did (the probe updates at that edge).
  `define XRST_WAIT_ACC(P, N0, OK) \
  begin \
    int w_; \
    w_ = 0; \
    #0.01; \
    while (P``_n_acc == N0 && w_ < WaitBound) begin \
      @(posedge clk_core or posedge clk_aon); \
      #0.01; \
      w_++; \
    end \
    OK = (P``_n_acc != N0); \
  end

  // ------------------------------- read and write phases ----------------------------------
  int unsigned n_cases;
  int unsigned n_rsp_before;  // responses before the reset fell
  int unsigned n_rsp_normal;  // outstanding at rst_aon_ni: normal response
  int unsigned n_rsp_error;  // outstanding at rst_aon_ni: error response

  // One case: an access of STAGE1 accepted at clk_core edge edge_idx after a clk_aon edge, the
  // reset d ns after the acceptance.
  task automatic access_case(input rst_kind_e k, input bit write, input real d, input int edge_idx,
                             input int hold);
    realtime t_acc;
    logic [31:0] data;
    logic [3:0] strb;
    logic [31:0] v_read;
    int unsigned n0;
    bit got;
    rb_rsp_t rsp;
    realtime t_rsp;
    string op;
    string arg;
    got = 1'b0;
    // New limits every case: a stale word of either register differs in every byte.
    m_stage1 = limit_value(m_stage1);
    m_stage2 = limit_value(m_stage1);
    wr(WDT_STAGE1, m_stage1, 4'hF);
    wr(WDT_STAGE2, m_stage2, 4'hF);
    v_read = m_stage1;
    data   = limit_value(m_stage1);
    strb   = 4'($urandom_range(15, 1));
    if (write) begin
      op  = "write";
      arg = $sformatf("0x%08h strobes 0x%h", data, strb);
    end else begin
      op  = "read";
      arg = $sformatf("holds 0x%08h", v_read);
    end
    tag = $sformatf(
        "%s of STAGE1 (%s), %s %0.1f ns after acceptance (clk_core edge %0d, %0d cycles)",
        op,
        arg,
        kind_str(
            k
        ),
        d,
        edge_idx,
        hold
    );
    @(posedge clk_aon);
    repeat (edge_idx) @(posedge clk_core);
    n0 = n_rsp;
    present(mk(WDT_STAGE1, write, data, strb), t_acc);
    wait_until(t_acc + d);
    if (n_rsp != n0) begin
      n_rsp_before++;
      chk(last_rsp.error === 1'b0 && last_rsp.rdata === (write ? 32'h0 : v_read),
          "response before the reset", $sformatf(
          "error %b rdata 0x%08h", last_rsp.error, last_rsp.rdata));
    end
    if (k != RstAon) begin
      // The core half is reset: the outstanding access gets no response.
      do_reset(k, hold);
    end else begin
      fork
        do_reset(k, hold);
        begin
          if (n_rsp == n0) begin
            wait_rsp(n0, got, rsp);
            t_rsp = t_last_rsp;
            chk(got, "access outstanding at rst_aon_ni answered once", "no response");
            if (got) begin
              if (rsp.error === 1'b1) n_rsp_error++;
              else n_rsp_normal++;
              chk(
                  (rsp.error === 1'b1 && rsp.rdata === 32'h0) || (rsp.error === 1'b0 &&
                  rsp.rdata === (write ? 32'h0 : v_read)),
                  "access outstanding at rst_aon_ni: its response or error", $sformatf(
                  "error %b rdata 0x%08h, expected error 0 rdata 0x%08h or error 1 rdata 0",
                  rsp.error,
                  rsp.rdata,
                  write ? 32'h0 : v_read
                  ));
            end
          end
        end
      join
    end
    // After rst_core_ni the write may have executed (wdt_xrst covers that case): only reads
    // here. After rst_aon_ni every register holds its reset value.
    read_check("STAGE2", WDT_STAGE2, m_stage2, " (first read after the reset)");
    // The outstanding access's response: a normal one only before the clk_core side entered
    // reset (from the response register, one cycle after the read data), the error at once
    // then (the cycle after, through the same register). t_xrst_core_fall is this reset's:
    // the clk_core side has left reset again for the read above.
    if (k == RstAon && got) begin
      if (rsp.error === 1'b1)
        chk(t_rsp > t_xrst_core_fall && t_rsp < t_xrst_core_fall + 2.0 * CoreNs + 0.5,
            "error response when the clk_core side enters reset", $sformatf(
            "%0.2f ns after xrst_core_n fell", t_rsp - t_xrst_core_fall));
      else
        chk(t_rsp < t_xrst_core_fall + CoreNs + 0.5,
            "normal response only before the clk_core side entered reset", $sformatf(
            "%0.2f ns after xrst_core_n fell", t_rsp - t_xrst_core_fall));
    end
    read_check("STAGE1", WDT_STAGE1, m_stage1, "");
    if (k != RstCore) read_all(" (after rst_aon_ni)");
    chk(reset_req === 1'b0, "no reset request", "reset_req_o high");
    n_cases++;
  endtask

  // ------------------------------- event phase --------------------------------------------
  int unsigned n_evt_cases;
  int unsigned n_evt_delivered;  // cases with every event of the word on err_o

  task automatic event_case(input rst_kind_e k, input bit stage2, input real d, input int hold);
    logic [N:1] mon;
    int unsigned n0;
    bit ok;
    int unsigned taken0;
    string s2_str;
    mon = '0;
    while (mon == '0) mon = N'($urandom);
    s2_str = "";
    if (stage2) s2_str = " and stage-2";
    tag = $sformatf(
        "stage-1%s expiry of harts (bits) 0x%0h, %s %0.1f ns after the event word (%0d)",
        s2_str,
        {
          mon, 1'b0
        },
        kind_str(
            k
        ),
        d,
        hold
    );
    m_monitor = mon;
    m_stage1 = EvtLimit;
    m_stage2 = stage2 ? EvtLimit : FarLimit;
    wr(WDT_MONITOR, {{(31 - N) {1'b0}}, mon, 1'b0}, 4'hF);
    wr(WDT_STAGE1, m_stage1, 4'hF);
    wr(WDT_STAGE2, m_stage2, 4'hF);
    n0 = p_evt_n_acc;
    taken0 = n_evt_bits_taken;
    // Enable: the count starts from 0, stage 1 (and stage 2) expire EvtLimit + 1 cycles later.
    m_enable = 1'b1;
    wr(WDT_CTRL, 32'h1, 4'hF);
    `XRST_WAIT_ACC(p_evt, n0, ok)
    chk(ok, "event word offered to the event cell", "no event word accepted");
    chk(p_evt_acc_word === {mon, stage2}, "event word of the expiry", $sformatf(
        "0x%0h, expected 0x%0h", p_evt_acc_word, {mon, stage2}));
    wait_until(p_evt_t_acc + d);
    m_status = {stage2, {(30 - N) {1'b0}}, mon, 1'b0};
    m_cause  = stage2 ? {1'b1, 7'h0, 8'd1, {(15 - N) {1'b0}}, mon, 1'b0} : '0;
    do_reset(k, hold);
    // The first read after the reset; the events, if taken, left err_o meanwhile.
    read_check("STATUS", WDT_STATUS, m_status, " (first read after the reset)");
    read_check("RESET_CAUSE", WDT_RESET_CAUSE, m_cause, "");
    chk(evt_owed == '0, "every taken event bit on err_o", $sformatf(
        "bits 0x%0h taken and not delivered", evt_owed));
    if (n_evt_bits_taken != taken0 && evt_owed == '0) n_evt_delivered++;
    read_all("");
    // Clean up: disable, clear STATUS and RESET_CAUSE.
    m_enable = 1'b0;
    wr(WDT_CTRL, 32'h0, 4'hF);
    wr(WDT_STATUS, 32'hFFFF_FFFF, 4'hF);
    wr(WDT_RESET_CAUSE, 32'hFFFF_FFFF, 4'hF);
    m_status = '0;
    m_cause  = '0;
    chk(reset_req === 1'b0, "no reset request", "reset_req_o high");
    n_evt_cases++;
  endtask

  // ------------------------------- heartbeat phase ----------------------------------------
  int unsigned n_hb_cases;
  int unsigned n_hb_resent;

  task automatic hb_case(input rst_kind_e k, input real d, input int edge_idx, input int hold);
    logic [N-1:0] harts;
    int unsigned n0;
    bit ok;
    logic [N:1] exp_flags;
    harts = '0;
    while (harts == '0) harts = N'($urandom);
    tag = $sformatf(
        "heartbeat of harts (bits) 0x%0h, %s %0.1f ns after the cell accepted it (edge %0d, %0d)",
        {
          harts, 1'b0
        },
        kind_str(
            k
        ),
        d,
        edge_idx,
        hold
    );
    // A kick clears every flag.
    wr(WDT_KICK, $urandom, 4'hF);
    m_flags  = '0;
    hb_taken = '0;
    @(posedge clk_aon);
    repeat (edge_idx) @(posedge clk_core);
    n0 = p_hb_n_acc;
    @(negedge clk_core);
    hb_set = harts;
    @(negedge clk_core);
    hb_set = '0;
    `XRST_WAIT_ACC(p_hb, n0, ok)
    chk(ok, "heartbeat word offered to the heartbeat cell", "no heartbeat word accepted");
    chk(p_hb_acc_word === harts, "heartbeat word", $sformatf(
        "0x%0h, expected 0x%0h", p_hb_acc_word, harts));
    wait_until(p_hb_t_acc + d);
    do_reset(k, hold);
    // The first read waits for the crossings to leave reset (the clk_core side entered it
    // before); a heartbeat sent again crosses meanwhile or in the wait after it.
    read_check("STAGE1", WDT_STAGE1, m_stage1, " (first read after the reset)");
    if (k == RstCore) begin
      // The pending requests are reset; the flags are those the always-on side took.
      exp_flags = m_flags | hb_taken;
    end else begin
      // The flags are reset; a heartbeat still in flight when the clk_core side entered reset is
      // sent again.
      exp_flags = p_hb_busy_at_rst ? harts : '0;
      if (p_hb_busy_at_rst) n_hb_resent++;
    end
    repeat (24) @(posedge clk_aon);
    m_flags = exp_flags;
    read_all("");
    n_hb_cases++;
  endtask

  // ------------------------------- voter-event phase -------------------------------------
  int unsigned n_verr_cases;
  logic [31:0] upset_val;

  task automatic verr_case(input rst_kind_e k, input real d, input int hold, input int copy);
    int unsigned n0;
    bit ok;
    int b;
    b = $urandom_range(31, 0);
    tag = $sformatf(
        "voter event of a STAGE2 copy %0d bit %0d, %s %0.1f ns after the transfer (%0d)",
        copy,
        b,
        kind_str(
            k
        ),
        d,
        hold
    );
    n0 = p_verr_n_acc;
    @(negedge clk_aon);
    upset_val = m_stage2;
    upset_val[b] = ~upset_val[b];
    case (copy)
      0: force u_dut.u_aon.u_stage2_q.copy_a_q = upset_val;
      1: force u_dut.u_aon.u_stage2_q.copy_b_q = upset_val;
      default: force u_dut.u_aon.u_stage2_q.copy_c_q = upset_val;
    endcase
    @(posedge clk_aon);
    case (copy)
      0: release u_dut.u_aon.u_stage2_q.copy_a_q;
      1: release u_dut.u_aon.u_stage2_q.copy_b_q;
      default: release u_dut.u_aon.u_stage2_q.copy_c_q;
    endcase
    `XRST_WAIT_ACC(p_verr, n0, ok)
    chk(ok, "voter transfer offered to the voter-event cell", "no transfer accepted");
    wait_until(p_verr_t_acc + d);
    do_reset(k, hold);
    read_check("STAGE2", WDT_STAGE2, m_stage2, " (first read after the reset)");
    repeat (24) @(posedge clk_aon);
    chk(verr_owed == 0, "every taken voter transfer on voter_err_o", $sformatf(
        "%0d taken and not delivered", verr_owed));
    read_all("");
    n_verr_cases++;
  endtask

  // ------------------------------- sequence -----------------------------------------------
  task automatic set_phase(input int ph);
    if (ph != 0) begin
      @(posedge clk_aon);
      aon_skew = 1.3;  // a new clk_aon phase against clk_core
      @(posedge clk_aon);
    end
  endtask

  initial begin
    int unsigned c;
    n_errors = 0;
    n_checks = 0;
    mon_on = 1'b0;
    n_acc = 0;
    n_rsp = 0;
    n_open = 0;
    n_cases = 0;
    n_evt_cases = 0;
    n_hb_cases = 0;
    n_verr_cases = 0;
    n_resets = 0;
    core_cycles = 0;
    evt_owed = '0;
    verr_owed = 0;
    hb_taken = '0;
    hb_set = '0;
    tag = "power-on";
    if ($bits(
            u_dut.u_cdc_acc.dst_data_o
        ) != AccW || $bits(
            u_dut.u_cdc_rdata.dst_data_o
        ) != WordW || $bits(
            u_dut.u_cdc_hb.dst_data_o
        ) != N || $bits(
            u_dut.u_cdc_evt.dst_data_o
        ) != N + 1 || $bits(
            u_dut.u_cdc_verr.dst_data_o
        ) != 1) begin
      $display("TEST FAILED: a crossing cell's word differs from the chapter's");
      $fatal(1, "tb_wdt_xrst_cells: probe");
    end
    // Power-on: both resets fall after time 0.
    rst_core_n = 1'b1;
    rst_aon_n = 1'b1;
    rb_valid = 1'b0;
    rb_req = '0;
    #0.01;
    rst_core_n = 1'b0;
    rst_aon_n  = 1'b0;
    repeat (4) @(posedge clk_aon);
    @(negedge clk_aon);
    rst_aon_n = 1'b1;
    repeat (2) @(negedge clk_core);
    rst_core_n = 1'b1;
    model_aon_reset();
    read_all(" (after power-on)");
    repeat (8) @(posedge clk_aon);
    evt_owed = '0;
    verr_owed = 0;
    mon_on = 1'b1;
    c = 0;
    for (int ph = 0; ph < NumAonPhases; ph++) begin
      set_phase(ph);
      for (int kk = 0; kk < 2; kk++) begin
        for (int e = 0; e < NumEdges; e++) begin
          for (int i = 0; i < NumAccDelays; i++) begin
            access_case(rst_kind_e'(kk), 1'b0, DelayFirst + DelayStep * real'(i), e, hold_of(
                        rst_kind_e'(kk), c));
            c++;
          end
        end
      end
      for (int e = 0; e < NumEdges; e++) begin
        for (int i = 0; i < NumAccDelays; i++) begin
          access_case(RstAon, 1'b1, DelayFirst + DelayStep * real'(i), e, hold_of(RstAon, c));
          c++;
        end
      end
      // Power-on reset (both together) while a read crosses, coarser steps.
      for (int e = 0; e < NumEdges; e++) begin
        for (int i = 0; i < NumAccDelays; i += PowerOnStride) begin
          access_case(RstBoth, 1'b0, DelayFirst + DelayStep * real'(i), e, hold_of(RstBoth, c));
          c++;
        end
      end
      for (int kk = 0; kk < 2; kk++) begin
        for (int s2 = 0; s2 < 2; s2++) begin
          for (int i = 0; i < NumCellDelays; i++) begin
            event_case(rst_kind_e'(kk), s2 != 0, DelayFirst + DelayStep * real'(i), hold_of(
                       rst_kind_e'(kk), c));
            c++;
          end
        end
      end
      for (int kk = 0; kk < 2; kk++) begin
        for (int i = 0; i < NumCellDelays; i++) begin
          hb_case(rst_kind_e'(kk), DelayFirst + DelayStep * real'(i), i % NumEdges, hold_of(
                  rst_kind_e'(kk), c));
          c++;
        end
      end
      for (int kk = 0; kk < 2; kk++) begin
        for (int i = 0; i < NumCellDelays; i++) begin
          verr_case(rst_kind_e'(kk), DelayFirst + DelayStep * real'(i), hold_of(rst_kind_e'(kk), c),
                    i % 3);
          c++;
        end
      end
    end
    tag = "end";
    $display("access cases %0d: response before the reset %0d; outstanding at rst_aon_ni: %0d %s",
             n_cases, n_rsp_before, n_rsp_normal + n_rsp_error,
             $sformatf("(normal response %0d, error %0d)", n_rsp_normal, n_rsp_error));
    $display("event cases %0d (every event delivered in %0d); heartbeat cases %0d (%0d sent again)",
             n_evt_cases, n_evt_delivered, n_hb_cases, n_hb_resent);
    $display("voter cases %0d: transfers taken %0d", n_verr_cases, n_verr_taken);
    $display(
        "cell words accepted / taken: access %0d/%0d, read data %0d/%0d, heartbeat %0d/%0d, %s",
        p_acc_n_acc, p_acc_n_take, p_rd_n_acc, p_rd_n_take, p_hb_n_acc, p_hb_n_take,
        $sformatf("event %0d/%0d, voter %0d/%0d", p_evt_n_acc, p_evt_n_take, p_verr_n_acc,
                  p_verr_n_take));
    $display("resets %0d, clk_core cycles %0d", n_resets, core_cycles);
    if (n_errors != 0) begin
      $display("mismatches per check:");
      foreach (cat_n[key]) $display("  %6d  %s", cat_n[key], key);
      $display("TEST FAILED: %0d mismatches in %0d checks", n_errors, n_checks);
      $fatal(1, "tb_wdt_xrst_cells: mismatches");
    end
    $display("checks: %0d", n_checks);
    $display("TEST PASSED");
    $finish;
  end

endmodule
