// tb_wdt_xrst: a core reset during a watchdog register access (idscp_wdt_top), written from the
// watchdog chapter (register access crossing, crossing resets, core-domain reset alone) and the
// watchdog table of the register chapter. clk_core 2.5 ns, clk_aon 10 ns; the resets are
// asserted asynchronously and released synchronously to their clocks.
// Each case: the control core side writes one register (STAGE1, STAGE2, CTRL with its enable
// flipped, or KICK; random data and strobes) through the WDT block; the write is accepted at a
// chosen clk_core edge of the clk_aon period (4 edges, 2 phases of clk_aon); rst_core_ni falls
// d = 20.1 to 37.1 ns (steps of 0.5 ns) after the acceptance, stays low for 2 to 40 clk_core
// cycles and is released. Checks:
// * Every access the always-on side executes is exactly an accepted one, once: the probe of the
//   access crossing's destination (the always-on port of the handshake cell u_cdc_acc, named in
//   the chapter: dst_valid_o && dst_ready_i at a clk_aon edge, dst_data_o the word) compares the
//   executed word with the word the register port accepted ({write, register index = offset
//   [4:2], strobes, wdata} as the chapter lists it; for a read the write flag and the index).
//   An access that was not accepted, a second execution, or a word that differs in any bit is a
//   mismatch.
// * After the reset, CTRL, STAGE1, STAGE2, MONITOR, FLAGS, STATUS and RESET_CAUSE read back
//   through the register port: the written register holds the new value if the probe saw the
//   write executed, the old one otherwise (either way the old or the new value); every other
//   register, CTRL's enable among them, is unchanged (the always-on domain keeps its registers
//   through rst_core_ni).
// * No response without an accepted request (the response of the interrupted access is
//   discarded); every access and the first one after the reset complete within their bounds.
// * The reset falls while the write is outstanding (before its response) in every case.
`include "idscp_tb_cfg.svh"

module tb_wdt_xrst;

  import idscp_pkg::*;
  import idscp_regmap_pkg::*;

  localparam idscp_cfg_pkg::cfg_t Cfg = `IDSCP_TB_CFG;
  localparam int N = Cfg.num_cmp_harts;
  localparam real CoreNs = 2.5;
  localparam real AonNs = 10.0;
  // Access word of the crossing (chapter, register access): write flag, register index, strobes,
  // write data.
  localparam int AccW = 1 + 3 + 4 + 32;
  localparam int MaxReports = 6;
  localparam longint unsigned MaxCoreCycles = 2_000_000;
  localparam int ReadyBound = 400;  // clk_core cycles to ready (first access after a reset: ~24)
  localparam int RspBound = 100;  // clk_core cycles from acceptance to the response (~22)
  localparam int NumDelays = 35;  // 20.1 .. 37.1 ns
  localparam real DelayFirst = 20.1;
  localparam real DelayStep = 0.5;
  localparam int NumEdges = 4;  // clk_core edges per clk_aon period
  localparam int NumAonPhases = 2;
  // CTRL fields (register chapter).
  localparam int CtrlEnable = 0;
  localparam int CtrlLock = 1;
  localparam string Written = "registers after the reset: written register old or new";
  localparam string Others = "registers after the reset: others unchanged";

  // Registers written by the cases.
  typedef enum int {
    CaseStage1,
    CaseCtrl,
    CaseKick,
    CaseStage2
  } case_reg_e;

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
      .hb_set_i      ('0),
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

  function automatic void chk(input bit ok, input string what, input string detail);
    n_checks++;
    if (ok) return;
    n_errors++;
    if (!cat_n.exists(what)) cat_n[what] = 0;
    cat_n[what]++;
    if (cat_n[what] <= MaxReports)
      $display("MISMATCH %0t [%s] %s: %s", $realtime, what, tag, detail);
  endfunction

  // Cycle watchdog.
  longint unsigned core_cycles;
  always @(posedge clk_core) begin
    core_cycles++;
    if (core_cycles > MaxCoreCycles) begin
      $display("TEST FAILED: watchdog: %0d clk_core cycles", MaxCoreCycles);
      $fatal(1, "tb_wdt_xrst: watchdog");
    end
  end

  // ------------------------------- accepted words and responses ---------------------------
  function automatic logic [AccW-1:0] acc_word(input rb_req_t r);
    return {r.write, r.addr[4:2], r.strb, r.wdata};
  endfunction

  function automatic string word_str(input logic [AccW-1:0] w);
    return $sformatf("{write %b, index %0d, strobes 0x%h, data 0x%08h}", w[39], w[38:36], w[35:32],
                     w[31:0]);
  endfunction

  logic [AccW-1:0] pend_word;  // the last accepted access, while not executed
  bit pend_valid;
  int n_open;  // accepted accesses without a response
  int unsigned n_acc;  // accesses accepted
  int unsigned n_rsp;  // responses
  rb_rsp_t last_rsp;
  always @(posedge clk_core) begin
    if (rst_core_n !== 1'b1) begin
      n_open = 0;
    end else begin
      if (rb_rsp_valid === 1'b1) begin
        chk(n_open > 0, "response only for an accepted request", "response without a request");
        if (n_open > 0) n_open--;
        n_rsp++;
        last_rsp = rb_rsp;
      end
      if (rb_valid === 1'b1 && rb_ready === 1'b1) begin
        pend_word  = acc_word(rb_req);
        pend_valid = 1'b1;
        n_open++;
        n_acc++;
      end
    end
  end

  // ------------------------------- probe of the executed accesses -------------------------
  // Destination of the access crossing: the always-on port of u_dut.u_cdc_acc (the chapter's
  // register-access handshake cell). The always-on half executes the presented word at the
  // clk_aon edge at which dst_valid_o and dst_ready_i are high.
  int unsigned n_exec;  // executions matched with an accepted access
  int unsigned n_exec_case;  // of the case's write
  bit case_armed;
  logic [AccW-1:0] case_word;
  bit in_reset;  // from the fall of rst_core_ni until the first access after it
  int unsigned n_exec_in_reset;  // case writes executed after rst_core_ni fell
  always @(posedge clk_aon) begin
    if (u_dut.u_cdc_acc.dst_valid_o === 1'b1 && u_dut.u_cdc_acc.dst_ready_i === 1'b1) begin
      logic [AccW-1:0] w;
      bit match;
      w = u_dut.u_cdc_acc.dst_data_o;
      match = pend_valid && (pend_word[39] ? (w === pend_word) : (w[39:36] === pend_word[39:36]));
      chk(match, "executed access equal to the accepted one", $sformatf(
          "always-on side executed %s, accepted and not executed: %s",
          word_str(
              w
          ),
          pend_valid ? word_str(
              pend_word
          ) : "none"
          ));
      if (match) begin
        pend_valid = 1'b0;
        n_exec++;
        if (case_armed && w === case_word) begin
          n_exec_case++;
          if (rst_core_n !== 1'b1 || in_reset) n_exec_in_reset++;
        end
      end
    end
  end

  // ------------------------------- register port ------------------------------------------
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

  // Presents a request from the next falling clk_core edge until it is accepted; t_acc is the
  // accepting edge.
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
    @(negedge clk_core);
    rb_valid = 1'b0;
    rb_req   = rb_req_t'({$urandom, $urandom, $urandom});
  endtask

  task automatic wait_rsp(output rb_rsp_t rsp);
    int unsigned n0;
    int n;
    n0 = n_rsp;
    n  = 0;
    while (n_rsp == n0 && n < RspBound) begin
      @(posedge clk_core);
      n++;
    end
    #0.01;
    chk(n_rsp != n0, "response within its bound", $sformatf(
        "no response within %0d clk_core cycles", RspBound));
    rsp = last_rsp;
  endtask

  task automatic wr(input logic [11:0] off, input logic [31:0] data, input logic [3:0] strb);
    realtime t;
    rb_rsp_t rsp;
    present(mk(off, 1'b1, data, strb), t);
    wait_rsp(rsp);
    chk(rsp.error === 1'b0, "write answered without error", $sformatf("offset 0x%03h", off));
  endtask

  task automatic rd(input logic [11:0] off, output logic [31:0] v);
    realtime t;
    rb_rsp_t rsp;
    present(mk(off, 1'b0, 32'h0, 4'hF), t);
    wait_rsp(rsp);
    chk(rsp.error === 1'b0, "read answered without error", $sformatf("offset 0x%03h", off));
    v = rsp.rdata;
  endtask

  // ------------------------------- register values (chapter) -------------------------------
  bit m_enable;
  logic [31:0] m_stage1;
  logic [31:0] m_stage2;

  function automatic logic [31:0] apply_strb(input logic [31:0] old, input logic [31:0] data,
                                             input logic [3:0] strb);
    logic [31:0] v;
    v = old;
    for (int b = 0; b < 4; b++) if (strb[b]) v[8*b+:8] = data[8*b+:8];
    return v;
  endfunction

  // Limit data: every byte differs from the old one; the top byte stays in 0x01..0x7F, so no
  // limit is ever reached in the test (the watchdog runs enabled, nothing is monitored).
  function automatic logic [31:0] limit_data(input logic [31:0] old);
    logic [31:0] d;
    for (int b = 0; b < 3; b++) d[8*b+:8] = old[8*b+:8] + 8'($urandom_range(255, 1));
    do d[31:24] = 8'($urandom_range(8'h7F, 8'h01)); while (d[31:24] == old[31:24]);
    return d;
  endfunction

  task automatic read_check(input string what, input string reg_name, input logic [11:0] off,
                            input logic [31:0] exp, input string note);
    logic [31:0] v;
    rd(off, v);
    chk(v === exp, what, $sformatf("%s 0x%08h, expected 0x%08h%s", reg_name, v, exp, note));
  endtask

  // ------------------------------- one case ------------------------------------------------
  int unsigned n_cases;
  int unsigned n_cases_exec;
  int unsigned n_cases_not;

  task automatic one_case(input case_reg_e k, input real d, input int edge_idx, input int hold,
                          input int aon_phase);
    logic [11:0] off;
    logic [31:0] data;
    logic [3:0] strb;
    logic [31:0] old_v;
    logic [31:0] new_v;
    realtime t_acc;
    bit executed;
    string note;
    int unsigned n_rsp0;
    case (k)
      CaseStage1: begin
        off   = WDT_STAGE1;
        old_v = m_stage1;
        data  = limit_data(old_v);
        strb  = 4'($urandom_range(15, 1));
        new_v = apply_strb(old_v, data, strb);
      end
      CaseStage2: begin
        off   = WDT_STAGE2;
        old_v = m_stage2;
        data  = limit_data(old_v);
        strb  = 4'($urandom_range(15, 1));
        new_v = apply_strb(old_v, data, strb);
      end
      CaseCtrl: begin
        off = WDT_CTRL;
        old_v = {31'h0, m_enable};
        data = $urandom;
        data[CtrlLock] = 1'b0;  // lock stays clear
        data[CtrlEnable] = !m_enable;
        strb = 4'($urandom_range(15, 0)) | 4'h1;
        new_v = {31'h0, !m_enable};
      end
      default: begin
        off   = WDT_KICK;
        old_v = '0;
        data  = $urandom;
        strb  = 4'($urandom_range(15, 0));
        new_v = '0;
      end
    endcase
    tag = $sformatf(
        "write 0x%08h strobes 0x%h to offset 0x%03h, rst_core_ni %0.1f ns after acceptance %0s",
        data,
        strb,
        off,
        d,
        $sformatf(
            "(clk_core edge %0d of the clk_aon period, clk_aon phase %0d, reset %0d cycles)",
            edge_idx,
            aon_phase,
            hold
        )
    );
    // Acceptance at the clk_core edge edge_idx + 1 after a rising clk_aon edge.
    @(posedge clk_aon);
    repeat (edge_idx) @(posedge clk_core);
    case_word   = acc_word(mk(off, 1'b1, data, strb));
    case_armed  = 1'b1;
    n_exec_case = 0;
    present(mk(off, 1'b1, data, strb), t_acc);
    n_rsp0 = n_rsp;
    #(t_acc + d - $realtime);
    chk(n_rsp == n_rsp0, "reset while the write is outstanding", $sformatf(
        "%0d response(s) before rst_core_ni fell", n_rsp - n_rsp0));
    rst_core_n = 1'b0;
    in_reset   = 1'b1;
    repeat (hold) @(posedge clk_core);
    @(negedge clk_core);
    rst_core_n = 1'b1;
    // Read back (the first read waits for the crossing to leave reset).
    begin
      logic [31:0] v;
      rd(WDT_CTRL, v);
      in_reset   = 1'b0;
      executed   = (n_exec_case != 0);
      case_armed = 1'b0;
      if (k == CaseCtrl) begin
        chk(v === (executed ? new_v : old_v), Written, $sformatf(
            "CTRL 0x%08h, expected 0x%08h (write %sexecuted; old 0x%08h, new 0x%08h)",
            v,
            executed ? new_v : old_v,
            executed ? "" : "not ",
            old_v,
            new_v
            ));
        if (executed) m_enable = !m_enable;
      end else begin
        chk(v === {31'h0, m_enable}, "registers after the reset: CTRL enable unchanged", $sformatf(
            "CTRL 0x%08h, expected 0x%08h", v, {31'h0, m_enable}));
      end
    end
    note = $sformatf(" (write %sexecuted; old 0x%08h, new 0x%08h)", executed ? "" : "not ", old_v,
                     new_v);
    if (k == CaseStage1) begin
      read_check(Written, "STAGE1", WDT_STAGE1, executed ? new_v : old_v, note);
      if (executed) m_stage1 = new_v;
    end else begin
      read_check(Others, "STAGE1", WDT_STAGE1, m_stage1, "");
    end
    if (k == CaseStage2) begin
      read_check(Written, "STAGE2", WDT_STAGE2, executed ? new_v : old_v, note);
      if (executed) m_stage2 = new_v;
    end else begin
      read_check(Others, "STAGE2", WDT_STAGE2, m_stage2, "");
    end
    read_check(Others, "MONITOR", WDT_MONITOR, '0, "");
    read_check(Others, "FLAGS", WDT_FLAGS, '0, "");
    read_check(Others, "STATUS", WDT_STATUS, '0, "");
    read_check(Others, "RESET_CAUSE", WDT_RESET_CAUSE, '0, "");
    chk(reset_req === 1'b0, "no reset request", "reset_req_o high");
    n_cases++;
    if (executed) n_cases_exec++;
    else n_cases_not++;
  endtask

  // ------------------------------- sequence -----------------------------------------------
  initial begin
    int unsigned c;
    n_errors = 0;
    n_checks = 0;
    n_exec = 0;
    n_acc = 0;
    n_rsp = 0;
    n_open = 0;
    pend_valid = 1'b0;
    case_armed = 1'b0;
    in_reset = 1'b0;
    n_exec_in_reset = 0;
    n_cases = 0;
    n_cases_exec = 0;
    n_cases_not = 0;
    core_cycles = 0;
    tag = "power-on";
    if ($bits(u_dut.u_cdc_acc.dst_data_o) != AccW) begin
      $display("TEST FAILED: the access crossing carries %0d bits, the chapter's word %0d",
               $bits(u_dut.u_cdc_acc.dst_data_o), AccW);
      $fatal(1, "tb_wdt_xrst: probe");
    end
    // Power-on: both resets fall after time 0 (flops with an asynchronous reset see the edge).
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
    // Configuration: running watchdog, limits far above the test's length, nothing monitored.
    m_enable   = 1'b1;
    m_stage1   = 32'h1234_5678;
    m_stage2   = 32'h2345_6789;
    wr(WDT_STAGE1, m_stage1, 4'hF);
    wr(WDT_STAGE2, m_stage2, 4'hF);
    wr(WDT_MONITOR, 32'h0, 4'hF);
    wr(WDT_CTRL, 32'h1, 4'hF);
    wr(WDT_KICK, 32'h0, 4'hF);
    c = 0;
    for (int ph = 0; ph < NumAonPhases; ph++) begin
      if (ph != 0) begin
        @(posedge clk_aon);
        aon_skew = 1.3;  // a new clk_aon phase against clk_core
        @(posedge clk_aon);
      end
      for (int k = 0; k < 4; k++) begin
        for (int e = 0; e < NumEdges; e++) begin
          for (int i = 0; i < NumDelays; i++) begin
            one_case(case_reg_e'(k), DelayFirst + DelayStep * real'(i), e, 2 + int'((c * 7) % 39),
                     ph);
            c++;
          end
        end
      end
    end
    tag = "end";
    $display("cases %0d: write executed %0d (%0d of them after rst_core_ni fell), not executed %0d",
             n_cases, n_cases_exec, n_exec_in_reset, n_cases_not);
    $display("accesses accepted %0d, executed %0d", n_acc, n_exec);
    chk(n_cases == NumAonPhases * 4 * NumEdges * NumDelays, "every case run", $sformatf(
        "%0d cases", n_cases));
    if (n_errors != 0) begin
      $display("mismatches per check:");
      foreach (cat_n[key]) $display("  %6d  %s", cat_n[key], key);
      $display("TEST FAILED: %0d mismatches in %0d checks", n_errors, n_checks);
      $fatal(1, "tb_wdt_xrst: mismatches");
    end
    $display("checks: %0d", n_checks);
    $display("TEST PASSED");
    $finish;
  end

endmodule
