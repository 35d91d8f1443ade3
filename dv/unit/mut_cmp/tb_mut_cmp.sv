// tb_mut_cmp: directed compute-core checks that the other compute-core tests leave open, on the
// compute-core unit environment (dv/unit/cmp_common), checked against the reference model:
// * every hart reads mstatus and mstatush (the pipeline chapter: mstatush reads 0); the
//   scoreboard compares each register write with the model;
// * abstract access on a halted hart (pipeline chapter, Debug): the first hart is halted by
//   halt_req in its final loop (cause 3, dpc = the loop's PC), mstatush is read (0), mscratch
//   and x7 are written and read back through acc_valid (acc_done two cycles after the request,
//   no acc_error, the read returns the written value, a write returns the old value), and the
//   hart resumes.
// The environment's cycle watchdog ends a hung simulation as a failure.
`include "idscp_tb_cfg.svh"

module tb_mut_cmp;
  import idscp_cmp_tb_pkg::*;

  localparam idscp_cfg_pkg::cfg_t Cfg = `IDSCP_TB_CFG;
  localparam int unsigned N = Cfg.num_cmp_harts;
  localparam logic [11:0] CsrMstatus = 12'h300;
  localparam logic [11:0] CsrMstatush = 12'h310;
  localparam logic [11:0] CsrMscratch = 12'h340;
  localparam logic [11:0] CsrDpc = 12'h7B1;
  localparam logic [2:0] CauseHaltReq = 3'd3;
  // acc_done follows the acc_valid pulse by two cycles (pipeline chapter).
  localparam int unsigned AccDoneCycles = 2;
  localparam int unsigned HaltWaitCycles = 1000;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  idscp_cmp_tb_if tb (.clk_i(clk));
  idscp_cmp_tb_dut u_dut (.tb(tb));

  idscp_cmp_env env;
  idscp_cmp_dir_progs prog;
  logic [31:0] pcs[];

  function automatic logic [31:0] code_of(int unsigned h);
    return h[0] ? env.lay.ext_code(h) : env.lay.itcm_code(h);
  endfunction

  // One abstract access of hart index h; returns acc_rdata.
  task automatic access (int unsigned h, bit csr, bit write, logic [11:0] addr, logic [31:0] wdata,
                         output logic [31:0] rdata);
    int unsigned n = 0;
    @(negedge clk);
    tb.dbg_req[h].acc_valid = 1'b1;
    tb.dbg_req[h].acc_csr   = csr;
    tb.dbg_req[h].acc_write = write;
    tb.dbg_req[h].acc_addr  = addr;
    tb.dbg_req[h].acc_wdata = wdata;
    @(negedge clk);
    tb.dbg_req[h].acc_valid = 1'b0;
    while (tb.dbg_rsp[h].acc_done !== 1'b1 && n < 10) begin
      @(negedge clk);
      n++;
    end
    rdata = tb.dbg_rsp[h].acc_rdata;
    void'(idscp_dv_pkg::idscp_report::check(
        tb.dbg_rsp[h].acc_done === 1'b1 && n + 1 == AccDoneCycles,
        "debug",
        $sformatf(
            "access 0x%03h (csr %0d write %0d): acc_done after %0d cycles, expected %0d",
            addr,
            csr,
            write,
            n + 1,
            AccDoneCycles)
    ));
    void'(idscp_dv_pkg::idscp_report::check(
        tb.dbg_rsp[h].acc_error === 1'b0,
        "debug",
        $sformatf(
            "access 0x%03h (csr %0d write %0d): acc_error", addr, csr, write)
    ));
  endtask

  task automatic expect_word(logic [31:0] got, logic [31:0] exp, string what);
    void'(idscp_dv_pkg::idscp_report::check(
        got === exp, "debug", $sformatf("%s: 0x%08h, expected 0x%08h", what, got, exp)
    ));
  endtask

  task automatic debug_access(int unsigned h, logic [31:0] loop_pc);
    logic [31:0] v;
    logic [31:0] old;
    int unsigned n = 0;
    @(negedge clk);
    tb.dbg_req[h].halt_req = 1'b1;
    while (tb.dbg_rsp[h].halted !== 1'b1 && n < HaltWaitCycles) begin
      @(negedge clk);
      n++;
    end
    if (tb.dbg_rsp[h].halted !== 1'b1) begin
      idscp_dv_pkg::idscp_report::error("debug", $sformatf("hart %0d did not halt", h + 1));
      tb.dbg_req[h].halt_req = 1'b0;
      return;
    end
    void'(idscp_dv_pkg::idscp_report::check(
        tb.dbg_rsp[h].halt_cause === CauseHaltReq,
        "debug",
        $sformatf(
            "halt cause %0d, expected %0d", tb.dbg_rsp[h].halt_cause, CauseHaltReq)
    ));
    access (h, 1'b1, 1'b0, CsrDpc, '0, v);
    expect_word(v, loop_pc, "dpc");
    access (h, 1'b1, 1'b0, CsrMstatush, '0, v);
    expect_word(v, '0, "mstatush");
    // CSR: the write returns the old value, the read the written one.
    access (h, 1'b1, 1'b0, CsrMscratch, '0, old);
    access (h, 1'b1, 1'b1, CsrMscratch, 32'h5A5A_1234, v);
    expect_word(v, old, "mscratch write (old value)");
    access (h, 1'b1, 1'b0, CsrMscratch, '0, v);
    expect_word(v, 32'h5A5A_1234, "mscratch read after the write");
    // GPR.
    access (h, 1'b0, 1'b1, 12'd7, 32'h0BAD_F00D, v);
    access (h, 1'b0, 1'b0, 12'd7, '0, v);
    expect_word(v, 32'h0BAD_F00D, "x7 read after the write");
    access (h, 1'b1, 1'b0, CsrMscratch, '0, v);
    expect_word(v, 32'h5A5A_1234, "mscratch after the x7 write");
    // Resume with the halt request cleared in the same cycle.
    @(negedge clk);
    tb.dbg_req[h].halt_req   = 1'b0;
    tb.dbg_req[h].resume_req = 1'b1;
    @(negedge clk);
    tb.dbg_req[h].resume_req = 1'b0;
    repeat (4) @(negedge clk);
    void'(idscp_dv_pkg::idscp_report::check(
        tb.dbg_rsp[h].halted === 1'b0, "debug", "still halted after resume"
    ));
  endtask

  task automatic run_all();
    bit [7:0] all_mask = 8'((1 << N) - 1);
    tb.rst_n = 1'b0;
    env = new(tb, Cfg);
    prog = new(env.lay);
    pcs = new[N];
    idscp_dv_pkg::idscp_report::info("phase", "mstatush, abstract CSR and GPR access");
    for (int unsigned h = 0; h < N; h++) begin
      pcs[h] = code_of(h);
      prog.begin_prog(h, pcs[h]);
      prog.a.emit(idscp_ref_pkg::idscp_rv_asm::csrrs(5'd5, CsrMstatus, 5'd0));
      prog.a.emit(idscp_ref_pkg::idscp_rv_asm::csrrs(5'd6, CsrMstatush, 5'd0));
      prog.end_prog(env.sys);
      env.sb.end_pc[h] = prog.end_pc;
    end
    env.finalize_image();
    env.reset_dut();
    fork
      env.run();
    join_none
    repeat (40) @(negedge clk);
    env.start_harts(all_mask, pcs);
    env.wait_done(all_mask);
    debug_access(0, env.sb.end_pc[0]);
    env.drain();
    env.check_memory();
    env.check_no_events();
    env.sb.report();
    disable fork;
    idscp_dv_pkg::idscp_report::final_verdict();
    $finish;
  endtask

  initial run_all();

endmodule
