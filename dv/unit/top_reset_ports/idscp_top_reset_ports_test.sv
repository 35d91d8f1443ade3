// idscp_top_reset_ports_test: transfers on the SoC-facing ports from the first clk_core edge
// after the core reset release (AMBA AXI, A3.1.2: a manager may drive ARVALID, AWVALID and WVALID
// high from the first rising edge after ARESETn is high; APB likewise). boot_hold_i = 1. Each
// case is its own reset: rst_core_ni rises between two clk_core edges (at three phases inside the
// cycle; the first case is the power-on release with rst_aon_ni released before, the later ones
// assert rst_core_ni alone), and the bench, driving the pins itself (no agent), starts one
// transfer right after the edge C that follows the rise or 1, 2 or 3 edges later:
// * an AXI subordinate read of BOOT_CTRL (0x0022_0000, ARLEN 0, ARSIZE 2, INCR): after its AR
//   handshake exactly one R beat, OKAY, RLAST, its RID, data 0x2 (release 0 after the reset,
//   boot-hold strap 1; AXI chapter and register chapter), no B;
// * an AXI write of BOOT_CTRL (release bit, WSTRB 0xF; AW and W presented together): after both
//   handshakes exactly one B, OKAY, its BID, no R; then a read of BOOT_CTRL returns 0x3 (release
//   set by the write);
// * an APB read of the debug module's ID register (offset 0x000): the transfer completes
//   (PREADY in the access phase; wait states allowed) with PSLVERR 0 and PRDATA 0x1D5C_D000
//   (debug chapter).
// Each valid is held until its handshake, every wait is bounded in clk_core cycles (handshake,
// response, quiet window after it), and a cycle watchdog bounds the whole run: a manager never
// waits for ever.
class idscp_top_reset_ports_test extends idscp_top_test;

  typedef enum int {
    KindAxiRead,
    KindAxiWrite,
    KindApbRead
  } kind_e;

  localparam logic [31:0] BootCtrlAddr = 32'h0022_0000;
  localparam logic [31:0] BootCtrlReset = 32'h0000_0002;  // release 0, boot-hold strap 1
  localparam logic [31:0] BootCtrlReleased = 32'h0000_0003;
  localparam logic [31:0] DbgIdValue = 32'h1D5C_D000;
  localparam logic [11:0] DbgIdOffset = 12'h000;
  localparam int unsigned NumOffsets = 4;  // edges after C: 0, 1, 2, 3
  localparam realtime CoreNs = 2.5;  // tb_top: clk_core period
  localparam int unsigned NumPhases = 3;
  localparam int unsigned HoldCycles = 20;  // rst_core_ni low
  localparam int unsigned HandshakeBound = 64;  // cycles from valid to the handshake
  localparam int unsigned RespBound = 64;  // cycles from the handshake to the response
  localparam int unsigned QuietCycles = 64;  // no further response after it
  localparam longint unsigned MaxCycles = 100000;  // whole run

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
  int unsigned cases_run;
  int unsigned cases_failed;
  logic [3:0] next_id;

  function new(string name, idscp_top_env env);
    super.new(name, env);
    axis = env.host.vif;
    apbv = env.apb.vif;
    sysv = env.sys;
    next_id = 4'h3;
  endfunction

  function string kind_name(kind_e k);
    case (k)
      KindAxiRead: return "AXI read of BOOT_CTRL";
      KindAxiWrite: return "AXI write of BOOT_CTRL";
      default: return "APB read of ID";
    endcase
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
      if (cyc > MaxCycles)
        idscp_report::fatal(name, $sformatf(
                            "cycle watchdog: run not finished after %0d clk_core cycles", MaxCycles
                            ));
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
  endtask

  // ------------------------------------------------------------------------------ AXI read
  // Presents one single-beat read of BOOT_CTRL right after the current edge (held until ARREADY),
  // waits for its R beat and checks it. Returns 0 on any failure.
  task automatic axi_read(string tag, logic [31:0] exp_data, output bit ok);
    idscp_axi_pkg::axis_ax_t ar;
    int unsigned n;
    int unsigned hs;
    ok = 1'b1;
    ar = '0;
    ar.id = next_id++;
    ar.addr = BootCtrlAddr;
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
    hs = n;
    n  = 0;
    do begin
      @(axis.cb);
      n++;
    end while (axis.cb.r_valid !== 1'b1 && n < RespBound);
    if (axis.cb.r_valid !== 1'b1) begin
      idscp_report::error(name, $sformatf(
                          "%s: AR handshake %0d edge(s) after ARVALID, no R beat within %0d cycles",
                          tag,
                          hs,
                          RespBound
                          ));
      ok = 1'b0;
      return;
    end
    if (axis.cb.r.data !== exp_data || axis.cb.r.resp !== idscp_axi_pkg::AXI_RESP_OKAY ||
        axis.cb.r.last !== 1'b1 || axis.cb.r.id !== ar.id) begin
      idscp_report::error(name, $sformatf(
                          {
                            "%s: R beat data 0x%08h resp %0d last %b id 0x%0h, ",
                            "expected 0x%08h OKAY 1 0x%0h"
                          },
                          tag,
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
  task automatic axi_write(string tag, output bit ok);
    idscp_axi_pkg::axis_ax_t aw;
    idscp_axi_pkg::axis_w_t w;
    bit aw_done;
    bit w_done;
    int unsigned n;
    ok = 1'b1;
    aw = '0;
    aw.id = next_id++;
    aw.addr = BootCtrlAddr;
    aw.len = 8'd0;
    aw.size = 3'd2;
    aw.burst = idscp_axi_pkg::AXI_BURST_INCR;
    w.data = 32'(1) << idscp_regmap_pkg::AXIS_BOOT_RELEASE;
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
      end
      if (!w_done && axis.cb.w_ready === 1'b1) begin
        w_done = 1'b1;
        axis.w_valid <= 1'b0;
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
    end while (axis.cb.b_valid !== 1'b1 && n < RespBound);
    if (axis.cb.b_valid !== 1'b1) begin
      idscp_report::error(
          name, $sformatf(
          "%s: AW and W handshakes done, no B within %0d cycles after them", tag, RespBound));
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

  // ------------------------------------------------------------------------------ APB read
  task automatic apb_read(string tag, output bit ok);
    int unsigned n;
    ok = 1'b1;
    apbv.psel <= 1'b1;
    apbv.penable <= 1'b0;
    apbv.pwrite <= 1'b0;
    apbv.paddr <= DbgIdOffset;
    apbv.pwdata <= '0;
    apbv.pstrb <= 4'h0;
    @(apbv.cb);  // end of the setup cycle
    apbv.penable <= 1'b1;
    n = 0;
    do begin
      @(apbv.cb);
      n++;
    end while (apbv.cb.pready !== 1'b1 && n < HandshakeBound);
    apbv.psel <= 1'b0;
    apbv.penable <= 1'b0;
    if (apbv.cb.pready !== 1'b1) begin
      idscp_report::error(name, $sformatf(
                          "%s: no PREADY within %0d access cycles", tag, HandshakeBound));
      ok = 1'b0;
      return;
    end
    if (apbv.cb.prdata !== DbgIdValue || apbv.cb.pslverr !== 1'b0) begin
      idscp_report::error(name, $sformatf(
                          {
                            "%s: transfer completed after %0d access cycle(s) with PRDATA 0x%08h ",
                            "PSLVERR %b, expected 0x%08h, 0"
                          },
                          tag,
                          n,
                          apbv.cb.prdata,
                          apbv.cb.pslverr,
                          DbgIdValue
                          ));
      ok = 1'b0;
    end
  endtask

  // ------------------------------------------------------------------------------ one case
  task automatic one_case(kind_e kind, int unsigned offset, int unsigned ph, bit power_on);
    string tag;
    bit ok;
    bit ok2;
    int unsigned exp_r;
    int unsigned exp_b;
    tag = $sformatf("%s, %0d edge(s) after C, rise %0.2f ns after C-1", kind_name(kind), offset,
                    rise_after[ph]);
    reset_release(power_on, rise_after[ph]);
    r_seen = 0;
    b_seen = 0;
    mon_on = 1'b1;
    repeat (offset) @(axis.cb);
    ok2   = 1'b1;
    exp_r = 0;
    exp_b = 0;
    case (kind)
      KindAxiRead: begin
        axi_read(tag, BootCtrlReset, ok);
        exp_r = 1;
      end
      KindAxiWrite: begin
        axi_write(tag, ok);
        exp_b = 1;
      end
      default: apb_read(tag, ok);
    endcase
    repeat (QuietCycles) @(axis.cb);
    if (ok) begin
      void'(idscp_report::check(
          r_seen == exp_r && b_seen == exp_b,
          name,
          $sformatf(
              "%s: %0d R beat(s) and %0d B response(s) on the port, expected %0d and %0d",
              tag,
              r_seen,
              b_seen,
              exp_r,
              exp_b)
      ));
      ok = (r_seen == exp_r && b_seen == exp_b);
    end
    if (kind == KindAxiWrite && ok) begin
      // The write's effect, read back.
      @(axis.cb);
      axi_read({tag, ", read back"}, BootCtrlReleased, ok2);
      repeat (QuietCycles) @(axis.cb);
      if (ok2) begin
        void'(idscp_report::check(
            r_seen == 1 && b_seen == 1,
            name,
            $sformatf(
                "%s, read back: %0d R beat(s) and %0d B response(s) on the port, expected 1 and 1",
                tag,
                r_seen,
                b_seen)
        ));
        ok2 = (r_seen == 1 && b_seen == 1);
      end
    end
    mon_on = 1'b0;
    cases_run++;
    if (!(ok && ok2)) cases_failed++;
    idscp_report::info(name, {tag, ": ", (ok && ok2) ? "ok" : "failed"});
  endtask

  virtual task run();
    bit first;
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
    for (int unsigned k = 0; k < 3; k++) begin
      for (int unsigned off = 0; off < NumOffsets; off++) begin
        for (int unsigned ph = 0; ph < NumPhases; ph++) begin
          one_case(kind_e'(k), off, ph, first);
          first = 1'b0;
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
