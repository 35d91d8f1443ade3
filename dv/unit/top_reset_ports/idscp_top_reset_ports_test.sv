// idscp_top_reset_ports_test: transfers on the SoC-facing ports from the first clk_core edge
// after the core reset release (AMBA AXI, A3.1.2: a manager may drive ARVALID, AWVALID and WVALID
// high from the first rising edge after ARESETn is high; APB likewise). boot_hold_i = 1. Each
// case is its own reset: rst_core_ni rises between two clk_core edges (at three phases inside the
// cycle; the first case is the power-on release with rst_aon_ni released before, the later ones
// assert rst_core_ni alone), and the bench, driving the pins itself (no agent), starts one
// transfer right after the edge C that follows the rise or 1, 2 or 3 edges later:
// * an AXI subordinate read of BOOT_CTRL (0x0022_0000): data 0x2 (release 0 after the reset,
//   boot-hold strap 1; AXI chapter and register chapter);
// * an AXI write of BOOT_CTRL (release bit), read back 0x3 (release set by the write);
// * an AXI read of the timer's MTIMECMP_LO[0] (register bus, shared segment): 0xFFFF_FFFF (its
//   reset value, register chapter); an AXI write of it, read back through the subordinate;
// * an AXI write of an ITCM word with a read of a DTCM word (AW, W and AR presented together),
//   and a write of a DTCM word with a read of an ITCM word: the read returns 0 (the init engine
//   writes every word with 0 after each reset, TCM chapter; both responses wait for it), the
//   written word is read back (the ITCM lane and the DTCM bank alternate between cases). Each
//   such case costs the init engine's D + 1 cycles (16,385 in server-main), so these two kinds
//   run at the four start edges with one rise phase each (phase = start edge mod 3), the other
//   kinds at every start edge and phase;
// * an APB read of the debug module's ID register (offset 0x000): PRDATA 0x1D5C_D000 (debug
//   chapter); an APB write of SB_ADDR (0x044, PSTRB 0xF), read back through the APB port.
// AXI transfers are single beats (LEN 0, SIZE 2, INCR, WSTRB 0xF; AW and W presented together).
// Checks: each valid is held until its handshake; no handshake and no completed APB transfer
// before edge C+3 (integration chapter, reset sequence); after the handshakes exactly one R beat
// (OKAY, RLAST, its RID, the expected data) for a read, exactly one B (OKAY, its BID) for a write
// and nothing on the other channel; an APB transfer completes (PREADY in the access phase, wait
// states allowed) with PSLVERR 0 and, for a read, the expected PRDATA; every write's effect is
// read back. Every wait is bounded in clk_core cycles (handshake; response: 64 cycles, for a TCM
// access the init engine's D + 1 edges, D = max(ITCM rows, words of one DTCM bank), plus 64;
// quiet window after it), and a cycle watchdog bounds the whole run: a manager never waits for
// ever.
class idscp_top_reset_ports_test extends idscp_top_test;

  typedef enum int {
    KindAxiRead,
    KindAxiWrite,
    KindApbRead,
    KindApbWrite,
    KindAxiRbRead,
    KindAxiRbWrite,
    KindAxiItcmWrDtcmRd,
    KindAxiDtcmWrItcmRd
  } kind_e;

  localparam int unsigned NumKinds = 8;
  localparam int unsigned NumTcmKinds = 2;  // the last two
  localparam logic [31:0] BootCtrlAddr = 32'h0022_0000;
  localparam logic [31:0] BootCtrlReset = 32'h0000_0002;  // release 0, boot-hold strap 1
  localparam logic [31:0] BootCtrlReleased = 32'h0000_0003;
  localparam logic [31:0] MtimecmpAddr = idscp_regmap_pkg::TimerBase
      + {20'h0, idscp_regmap_pkg::TIMER_MTIMECMP};  // MTIMECMP_LO[0]
  localparam logic [31:0] MtimecmpReset = 32'hFFFF_FFFF;
  localparam logic [31:0] TcmInitValue = 32'h0000_0000;
  localparam logic [31:0] DbgIdValue = 32'h1D5C_D000;
  localparam logic [11:0] DbgIdOffset = 12'h000;
  localparam logic [11:0] DbgSbAddrOffset = 12'h044;  // debug chapter, register map
  localparam int unsigned NumOffsets = 4;  // edges after C: 0, 1, 2, 3
  localparam realtime CoreNs = 2.5;  // tb_top: clk_core period
  localparam int unsigned NumPhases = 3;
  localparam int unsigned HoldCycles = 20;  // rst_core_ni low
  localparam int unsigned FirstEdge = 3;  // earliest handshake or completion: edge C+3
  localparam int unsigned HandshakeBound = 64;  // cycles from valid to the handshake
  localparam int unsigned RespBound = 64;  // cycles from the handshake to the response
  localparam int unsigned QuietCycles = 64;  // no further response after it

  // Times of the rise inside the cycle, ns after the edge C-1.
  realtime rise_after[NumPhases] = '{0.3, 1.25, 2.2};

  virtual idscp_tb_axis_if axis;
  virtual idscp_tb_apb_if apbv;
  virtual idscp_tb_sys_if sysv;

  // Responses seen on the ports during a case (monitor).
  int unsigned r_seen;
  int unsigned b_seen;
  bit mon_on;
  longint unsigned cyc;
  longint unsigned max_cyc;
  int unsigned cases_run;
  int unsigned cases_failed;
  logic [3:0] next_id;
  realtime t_edge_c;  // time of the edge C of the current case
  int unsigned tcm_init_edges;  // TCM chapter, init engine: D + 1

  function new(string name, idscp_top_env env);
    int unsigned d;
    super.new(name, env);
    axis = env.host.vif;
    apbv = env.apb.vif;
    sysv = env.sys;
    next_id = 4'h3;
    d = env.cfg.itcm_bytes / 8;
    if (env.cfg.dtcm_bytes / 8 > d) d = env.cfg.dtcm_bytes / 8;
    tcm_init_edges = d + 1;
    // Per case: the reset, the waits of its transfers at their bounds, the quiet windows.
    max_cyc = longint'((NumKinds - NumTcmKinds) * NumOffsets * NumPhases + NumTcmKinds *
                       NumOffsets) * longint'(HoldCycles + 8 + 2 * (HandshakeBound +
                       tcm_init_edges + RespBound + QuietCycles));
  endfunction

  function string kind_name(kind_e k);
    case (k)
      KindAxiRead: return "AXI read of BOOT_CTRL";
      KindAxiWrite: return "AXI write of BOOT_CTRL";
      KindApbRead: return "APB read of ID";
      KindApbWrite: return "APB write of SB_ADDR";
      KindAxiRbRead: return "AXI read of MTIMECMP_LO[0]";
      KindAxiRbWrite: return "AXI write of MTIMECMP_LO[0]";
      KindAxiItcmWrDtcmRd: return "AXI write of an ITCM word and read of a DTCM word";
      default: return "AXI write of a DTCM word and read of an ITCM word";
    endcase
  endfunction

  // ------------------------------------------------------------------------------ targets
  // TCM words of case idx: the ITCM lane (address bit 2) and the DTCM bank (offset bit
  // log2(dtcm_bytes) - 1, TCM chapter) alternate; every word inside the smaller configuration.
  function logic [31:0] itcm_word(int unsigned idx);
    return idscp_pkg::ItcmBase + 32'h0000_0140 + 32'(16 * idx) + 32'(4 * (idx % 2));
  endfunction

  function logic [31:0] dtcm_word(int unsigned idx);
    return idscp_pkg::DtcmBase + 32'(env.cfg.dtcm_bytes / 2) * 32'(idx % 2) + 32'h0000_0260 +
        32'(8 * idx);
  endfunction

  // Write data of case idx: no byte 0x00 or 0xFF (neither the TCM init value nor MTIMECMP's
  // reset value, in any byte), different in every case.
  function logic [31:0] wdata_of(int unsigned idx);
    logic [7:0] i;
    i = 8'(idx);
    return {8'h11 + 8'h13 * i, 8'h5A ^ i, 8'hC3 - i, 8'h27 + i};
  endfunction

  // Clock edges after the edge C at the current time (the task returned from an edge).
  function int unsigned edges_after_c();
    return int'(($realtime - t_edge_c) / (CoreNs * 1ns) + 0.5);
  endfunction

  // Response bound of an access to addr: a TCM access waits for the init engine.
  function int unsigned resp_bound(logic [31:0] addr);
    idscp_pkg::region_e r;
    r = idscp_pkg::decode_region(addr);
    if (r == idscp_pkg::REGION_ITCM || r == idscp_pkg::REGION_DTCM)
      return tcm_init_edges + RespBound;
    return RespBound;
  endfunction

  // ------------------------------------------------------------------------------ pins
  function void idle_pins();
    axis.aw_valid <= 1'b0;
    axis.w_valid <= 1'b0;
    axis.ar_valid <= 1'b0;
    axis.b_ready <= 1'b1;
    axis.r_ready <= 1'b1;
    axis.aw <= '0;
    axis.w <= '0;
    axis.ar <= '0;
    apbv.psel <= 1'b0;
    apbv.penable <= 1'b0;
    apbv.pwrite <= 1'b0;
    apbv.paddr <= '0;
    apbv.pwdata <= '0;
    apbv.pstrb <= '0;
  endfunction

  // Counts every R and B handshake (the bench keeps RREADY and BREADY high) and the cycles.
  task monitor();
    forever begin
      @(axis.cb);
      cyc++;
      if (cyc > max_cyc)
        idscp_report::fatal(name, $sformatf(
                            "cycle watchdog: run not finished after %0d clk_core cycles", max_cyc));
      if (!mon_on) continue;
      if (axis.cb.r_valid === 1'b1 && axis.cb.r_ready === 1'b1) r_seen++;
      if (axis.cb.b_valid === 1'b1 && axis.cb.b_ready === 1'b1) b_seen++;
    end
  endtask

  // ------------------------------------------------------------------------------ reset
  // Asserts rst_core_ni (not at a clock edge), holds it, and releases it phase ns after a clk_core
  // edge (edge C-1); returns after the edge C. With power_on, rst_aon_ni is released first.
  task reset_release(bit power_on, realtime phase);
    if (!power_on) begin
      #0.77ns;
      sysv.rst_core_n = 1'b0;
    end
    repeat (HoldCycles) @(posedge sysv.clk_core);
    if (power_on) begin
      #0.4ns;
      sysv.rst_aon_n = 1'b1;
      repeat (3) @(posedge sysv.clk_core);
    end
    @(posedge sysv.clk_core);
    #(phase * 1ns);
    sysv.rst_core_n = 1'b1;
    @(axis.cb);  // edge C
    t_edge_c = $realtime;
  endtask

  // No handshake or completion before edge C+3 (integration chapter, reset sequence).
  function bit check_first_edge(string tag, string what);
    int unsigned e;
    e = edges_after_c();
    return idscp_report::check(
        e >= FirstEdge,
        name,
        $sformatf(
            "%s: %s at edge C+%0d, before edge C+%0d", tag, what, e, FirstEdge)
    );
  endfunction

  // ------------------------------------------------------------------------------ AXI read
  // Presents one single-beat read of addr right after the current edge (held until ARREADY),
  // waits for its R beat and checks it. Returns 0 on any failure.
  task automatic axi_read(string tag, logic [31:0] addr, logic [31:0] exp_data, output bit ok);
    idscp_axi_pkg::axis_ax_t ar;
    int unsigned n;
    int unsigned hs;
    int unsigned bound;
    ok = 1'b1;
    bound = resp_bound(addr);
    ar = '0;
    ar.id = next_id++;
    ar.addr = addr;
    ar.len = 8'd0;
    ar.size = 3'd2;
    ar.burst = idscp_axi_pkg::AXI_BURST_INCR;
    axis.ar <= ar;
    axis.ar_valid <= 1'b1;
    n = 0;
    do begin
      @(axis.cb);
      n++;
    end while (axis.cb.ar_ready !== 1'b1 && n < HandshakeBound);
    axis.ar_valid <= 1'b0;
    if (axis.cb.ar_ready !== 1'b1) begin
      idscp_report::error(name, $sformatf(
                          "%s: no ARREADY within %0d cycles of ARVALID", tag, HandshakeBound));
      ok = 1'b0;
      return;
    end
    if (!check_first_edge(tag, "AR handshake")) ok = 1'b0;
    hs = n;
    n  = 0;
    do begin
      @(axis.cb);
      n++;
    end while (axis.cb.r_valid !== 1'b1 && n < bound);
    if (axis.cb.r_valid !== 1'b1) begin
      idscp_report::error(
          name, $sformatf(
          "%s: AR handshake %0d edge(s) after ARVALID, no R beat within %0d cycles", tag, hs, bound
          ));
      ok = 1'b0;
      return;
    end
    if (axis.cb.r.data !== exp_data || axis.cb.r.resp !== idscp_axi_pkg::AXI_RESP_OKAY ||
        axis.cb.r.last !== 1'b1 || axis.cb.r.id !== ar.id) begin
      idscp_report::error(name, $sformatf(
                          {
                            "%s: R beat of 0x%08h data 0x%08h resp %0d last %b id 0x%0h, ",
                            "expected 0x%08h OKAY 1 0x%0h"
                          },
                          tag,
                          addr,
                          axis.cb.r.data,
                          axis.cb.r.resp,
                          axis.cb.r.last,
                          axis.cb.r.id,
                          exp_data,
                          ar.id
                          ));
      ok = 1'b0;
    end
  endtask

  // ------------------------------------------------------------------------------ AXI write
  task automatic axi_write(string tag, logic [31:0] addr, logic [31:0] data, output bit ok);
    idscp_axi_pkg::axis_ax_t aw;
    idscp_axi_pkg::axis_w_t w;
    bit aw_done;
    bit w_done;
    int unsigned n;
    int unsigned bound;
    ok = 1'b1;
    bound = resp_bound(addr);
    aw = '0;
    aw.id = next_id++;
    aw.addr = addr;
    aw.len = 8'd0;
    aw.size = 3'd2;
    aw.burst = idscp_axi_pkg::AXI_BURST_INCR;
    w.data = data;
    w.strb = 4'hF;
    w.last = 1'b1;
    axis.aw <= aw;
    axis.aw_valid <= 1'b1;
    axis.w <= w;
    axis.w_valid <= 1'b1;
    aw_done = 1'b0;
    w_done = 1'b0;
    n = 0;
    do begin
      @(axis.cb);
      n++;
      if (!aw_done && axis.cb.aw_ready === 1'b1) begin
        aw_done = 1'b1;
        axis.aw_valid <= 1'b0;
        if (!check_first_edge(tag, "AW handshake")) ok = 1'b0;
      end
      if (!w_done && axis.cb.w_ready === 1'b1) begin
        w_done = 1'b1;
        axis.w_valid <= 1'b0;
        if (!check_first_edge(tag, "W handshake")) ok = 1'b0;
      end
    end while (!(aw_done && w_done) && n < HandshakeBound);
    axis.aw_valid <= 1'b0;
    axis.w_valid  <= 1'b0;
    if (!(aw_done && w_done)) begin
      idscp_report::error(name, $sformatf(
                          "%s: AW handshake %b, W handshake %b within %0d cycles of the valids",
                          tag,
                          aw_done,
                          w_done,
                          HandshakeBound
                          ));
      ok = 1'b0;
      return;
    end
    n = 0;
    do begin
      @(axis.cb);
      n++;
    end while (axis.cb.b_valid !== 1'b1 && n < bound);
    if (axis.cb.b_valid !== 1'b1) begin
      idscp_report::error(
          name, $sformatf(
          "%s: AW and W handshakes done, no B within %0d cycles after them", tag, bound));
      ok = 1'b0;
      return;
    end
    if (axis.cb.b.resp !== idscp_axi_pkg::AXI_RESP_OKAY || axis.cb.b.id !== aw.id) begin
      idscp_report::error(name, $sformatf(
                          "%s: B resp %0d id 0x%0h, expected OKAY id 0x%0h",
                          tag,
                          axis.cb.b.resp,
                          axis.cb.b.id,
                          aw.id
                          ));
      ok = 1'b0;
    end
  endtask

  // ------------------------------------------------------------------------------ APB
  // One transfer from the current edge: setup cycle, then the access phase until PREADY.
  task automatic apb_transfer(string tag, bit write, logic [11:0] offset, logic [31:0] wdata,
                              logic [31:0] exp_rdata, bit first, output bit ok);
    int unsigned n;
    string op;
    string any;
    ok = 1'b1;
    apbv.psel <= 1'b1;
    apbv.penable <= 1'b0;
    apbv.pwrite <= write;
    apbv.paddr <= offset;
    apbv.pwdata <= write ? wdata : '0;
    apbv.pstrb <= write ? 4'hF : 4'h0;
    @(apbv.cb);  // end of the setup cycle
    apbv.penable <= 1'b1;
    n = 0;
    do begin
      @(apbv.cb);
      n++;
    end while (apbv.cb.pready !== 1'b1 && n < HandshakeBound);
    apbv.psel <= 1'b0;
    apbv.penable <= 1'b0;
    apbv.pwrite <= 1'b0;
    if (apbv.cb.pready !== 1'b1) begin
      idscp_report::error(name, $sformatf(
                          "%s: no PREADY within %0d access cycles", tag, HandshakeBound));
      ok = 1'b0;
      return;
    end
    if (first && !check_first_edge(tag, "APB transfer completed")) ok = 1'b0;
    if (apbv.cb.pslverr !== 1'b0 || (!write && apbv.cb.prdata !== exp_rdata)) begin
      if (write) begin
        op  = "write";
        any = "(any) ";
      end else begin
        op  = "read";
        any = "";
      end
      idscp_report::error(name, $sformatf(
                          "%s: %s of 0x%03h completed after %0d access cycle(s) with %s",
                          tag,
                          op,
                          offset,
                          n,
                          $sformatf(
                              "PRDATA 0x%08h PSLVERR %b, expected %s0x%08h, 0",
                              apbv.cb.prdata,
                              apbv.cb.pslverr,
                              any,
                              exp_rdata
                          )
                          ));
      ok = 1'b0;
    end
  endtask

  // ------------------------------------------------------------------------------ one case
  // The transfer of the case from the current edge and, for a write, its read back. exp_r and
  // exp_b: R beats and B responses expected on the port in the case.
  task automatic run_kind(kind_e kind, string tag, int unsigned idx, output bit ok,
                          output int unsigned exp_r, output int unsigned exp_b,
                          output logic [31:0] rb_addr, output logic [31:0] rb_exp,
                          output bit apb_rb);
    logic [31:0] d;
    bit ok_w;
    bit ok_r;
    d = wdata_of(idx);
    exp_r = 0;
    exp_b = 0;
    rb_addr = '0;
    rb_exp = '0;
    apb_rb = 1'b0;
    case (kind)
      KindAxiRead: begin
        axi_read(tag, BootCtrlAddr, BootCtrlReset, ok);
        exp_r = 1;
      end
      KindAxiWrite: begin
        axi_write(tag, BootCtrlAddr, 32'(1) << idscp_regmap_pkg::AXIS_BOOT_RELEASE, ok);
        exp_b   = 1;
        rb_addr = BootCtrlAddr;
        rb_exp  = BootCtrlReleased;
      end
      KindApbRead: apb_transfer(tag, 1'b0, DbgIdOffset, '0, DbgIdValue, 1'b1, ok);
      KindApbWrite: begin
        apb_transfer(tag, 1'b1, DbgSbAddrOffset, d, '0, 1'b1, ok);
        apb_rb = 1'b1;
        rb_exp = d;
      end
      KindAxiRbRead: begin
        axi_read(tag, MtimecmpAddr, MtimecmpReset, ok);
        exp_r = 1;
      end
      KindAxiRbWrite: begin
        axi_write(tag, MtimecmpAddr, d, ok);
        exp_b   = 1;
        rb_addr = MtimecmpAddr;
        rb_exp  = d;
      end
      KindAxiItcmWrDtcmRd: begin
        fork
          axi_write(tag, itcm_word(idx), d, ok_w);
          axi_read(tag, dtcm_word(idx), TcmInitValue, ok_r);
        join
        ok      = ok_w && ok_r;
        exp_r   = 1;
        exp_b   = 1;
        rb_addr = itcm_word(idx);
        rb_exp  = d;
      end
      default: begin
        fork
          axi_write(tag, dtcm_word(idx), d, ok_w);
          axi_read(tag, itcm_word(idx), TcmInitValue, ok_r);
        join
        ok      = ok_w && ok_r;
        exp_r   = 1;
        exp_b   = 1;
        rb_addr = dtcm_word(idx);
        rb_exp  = d;
      end
    endcase
  endtask

  // Checks the R and B counts of the case on the port.
  function bit check_counts(string tag, int unsigned exp_r, int unsigned exp_b);
    return idscp_report::check(
        r_seen == exp_r && b_seen == exp_b,
        name,
        $sformatf(
            "%s: %0d R beat(s) and %0d B response(s) on the port, expected %0d and %0d",
            tag,
            r_seen,
            b_seen,
            exp_r,
            exp_b)
    );
  endfunction

  task automatic one_case(kind_e kind, int unsigned offset, int unsigned ph, int unsigned idx,
                          bit power_on);
    string tag;
    bit ok;
    bit ok2;
    int unsigned exp_r;
    int unsigned exp_b;
    logic [31:0] rb_addr;
    logic [31:0] rb_exp;
    bit apb_rb;
    tag = $sformatf("%s, %0d edge(s) after C, rise %0.2f ns after C-1", kind_name(kind), offset,
                    rise_after[ph]);
    reset_release(power_on, rise_after[ph]);
    r_seen = 0;
    b_seen = 0;
    mon_on = 1'b1;
    repeat (offset) @(axis.cb);
    ok2 = 1'b1;
    run_kind(kind, tag, idx, ok, exp_r, exp_b, rb_addr, rb_exp, apb_rb);
    repeat (QuietCycles) @(axis.cb);
    if (ok) ok = check_counts(tag, exp_r, exp_b);
    if (ok && (exp_b != 0 || apb_rb)) begin
      // The write's effect, read back.
      @(axis.cb);
      if (apb_rb) begin
        apb_transfer({tag, ", read back"}, 1'b0, DbgSbAddrOffset, '0, rb_exp, 1'b0, ok2);
      end else begin
        axi_read({tag, ", read back"}, rb_addr, rb_exp, ok2);
        exp_r++;
      end
      repeat (QuietCycles) @(axis.cb);
      if (ok2) ok2 = check_counts({tag, ", read back"}, exp_r, exp_b);
    end
    mon_on = 1'b0;
    cases_run++;
    if (!(ok && ok2)) cases_failed++;
    idscp_report::info(name, {tag, ": ", (ok && ok2) ? "ok" : "failed"});
  endtask

  virtual task run();
    bit first;
    int unsigned idx;
    idle_pins();
    irq_idle();
    fork
      env.axi_mem.run();  // answers any traffic of the manager port
      monitor();
    join_none
    env.sys.boot_addr = BootAddr;
    env.sys.boot_hold = 1'b1;
    env.sys.test_en = 1'b0;
    first = 1'b1;
    for (int unsigned k = 0; k < NumKinds; k++) begin
      idx = 0;
      for (int unsigned off = 0; off < NumOffsets; off++) begin
        for (int unsigned ph = 0; ph < NumPhases; ph++) begin
          if (k >= NumKinds - NumTcmKinds && ph != off % NumPhases) continue;
          one_case(kind_e'(k), off, ph, idx, first);
          first = 1'b0;
          idx++;
        end
      end
    end
    idscp_report::info(name, $sformatf(
                       "%0d cases, %0d failed, %0d clk_core cycles", cases_run, cases_failed, cyc));
  endtask

  function void irq_idle();
    env.irq.reset();
  endfunction

  virtual function void report();
  endfunction

endclass
