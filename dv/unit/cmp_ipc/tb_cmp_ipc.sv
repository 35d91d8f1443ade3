// tb_cmp_ipc: compute-core throughput on a bitwise CRC32 of a 64-byte buffer per hart, code and
// data in cacheable external memory. Each hart runs the loop four times; the first pass warms the
// caches. Steady-state window: from the end of the first pass to the end of the last pass (with
// four harts: from the last hart's end of pass one to the first hart's end of its last pass);
// IPC = instructions retired in the window / cycles of the window. Targets (server-main): one
// hart alone 0.55, four harts 0.85 aggregate; a miss fails the test. The CRC results are checked
// against an independent computation and every instruction against the reference model.
`include "idscp_tb_cfg.svh"

module tb_cmp_ipc;
  import idscp_cmp_tb_pkg::*;
  typedef idscp_ref_pkg::idscp_rv_asm asm_t;

  localparam idscp_cfg_pkg::cfg_t Cfg = `IDSCP_TB_CFG;
  localparam int unsigned N = Cfg.num_cmp_harts;
  localparam logic [31:0] CodeBase = 32'h8000_8000;
  localparam logic [31:0] BufBase = 32'h8020_0000;
  localparam int unsigned Passes = 4;
  localparam real Target1 = 0.55;
  localparam real Target4 = 0.85;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  idscp_cmp_tb_if tb (.clk_i(clk));
  idscp_cmp_tb_dut u_dut (.tb(tb));

  logic [31:0] marker_pc;
  int unsigned rec_cycle[$];
  int unsigned marks[8][$];  // per hart: cycles of the pass-end marker
  int unsigned cyc;

  function automatic logic [31:0] crc32(idscp_cmp_mem_sys sys, logic [31:0] buf_addr);
    logic [31:0] c = 32'hFFFF_FFFF;
    for (int unsigned i = 0; i < 64; i++) begin
      c ^= 32'(sys.img.read8(buf_addr + i));
      for (int unsigned k = 0; k < 8; k++) c = (c >> 1) ^ (32'hEDB8_8320 & {32{c[0]}});
    end
    return ~c;
  endfunction

  function automatic void build_program(idscp_cmp_mem_sys sys);
    asm_t a = new(CodeBase);
    a.emit(asm_t::csrrs(5'd5, 12'hF14, 5'd0));
    a.emit(asm_t::slli(5'd5, 5'd5, 7));
    a.li(5'd10, BufBase);
    a.emit(asm_t::add(5'd10, 5'd10, 5'd5));
    a.li(5'd15, 32'hEDB8_8320);
    a.li(5'd13, Passes);
    a.label("outer");
    a.emit(asm_t::addi(5'd6, 5'd0, -1));
    a.emit(asm_t::addi(5'd7, 5'd10, 0));
    a.emit(asm_t::addi(5'd8, 5'd10, 64));
    a.label("byte_loop");
    a.emit(asm_t::lbu(5'd9, 5'd7, 0));
    a.emit(asm_t::addi(5'd7, 5'd7, 1));
    a.emit(asm_t::xor_(5'd6, 5'd6, 5'd9));
    a.emit(asm_t::addi(5'd16, 5'd0, 8));
    a.label("bit_loop");
    a.emit(asm_t::andi(5'd17, 5'd6, 1));
    a.emit(asm_t::sub(5'd17, 5'd0, 5'd17));
    a.emit(asm_t::and_(5'd17, 5'd17, 5'd15));
    a.emit(asm_t::srli(5'd6, 5'd6, 1));
    a.emit(asm_t::xor_(5'd6, 5'd6, 5'd17));
    a.emit(asm_t::addi(5'd16, 5'd16, -1));
    a.br(3'b001, 5'd16, 5'd0, "bit_loop");
    a.br(3'b001, 5'd7, 5'd8, "byte_loop");
    a.emit(asm_t::xori(5'd6, 5'd6, -1));
    a.emit(asm_t::sw(5'd6, 5'd10, 64));
    marker_pc = a.here();
    a.emit(asm_t::addi(5'd13, 5'd13, -1));
    a.br(3'b001, 5'd13, 5'd0, "outer");
    a.label("end");
    a.j_to(5'd0, "end");
    a.finish();
    foreach (a.bytes[i]) sys.img.write8(CodeBase + i, a.bytes[i]);
  endfunction

  // Runs the loop on the harts of mask and returns the steady-state IPC.
  task automatic measure(bit [7:0] mask, output real ipc);
    idscp_cmp_env env;
    logic [31:0] pcs[];
    int unsigned w0;
    int unsigned w1;
    int unsigned n;
    env = new(tb, Cfg);
    env.knobs.set_fast(10);
    build_program(env.sys);
    pcs = new[N];
    for (int unsigned h = 0; h < N; h++) begin
      pcs[h] = CodeBase;
      env.sb.end_pc[h] = marker_pc + 8;
      for (int unsigned i = 0; i < 128; i++) begin
        env.sys.img.write8(BufBase + (h + 1) * 128 + i, 8'($urandom()));
      end
      marks[h].delete();
    end
    rec_cycle.delete();
    env.finalize_image();
    env.reset_dut();
    cyc = 0;
    fork
      env.run();
      forever begin
        @(negedge clk);
        #3;
        cyc = env.cycle;
        if (tb.retire.valid === 1'b1 && !tb.retire.trap && mask[tb.retire.hart-1]) begin
          rec_cycle.push_back(cyc);
          if (tb.retire.pc == marker_pc) marks[tb.retire.hart-1].push_back(cyc);
        end
      end
    join_none
    repeat (40) @(negedge clk);
    env.start_harts(mask, pcs);
    env.wait_done(mask);
    env.drain();
    disable fork;
    env.sb.report_ipc();
    env.check_memory();
    env.check_no_events();
    w0 = 0;
    w1 = '1;
    for (int unsigned h = 0; h < N; h++) begin
      logic [31:0] bufa = BufBase + (h + 1) * 128;
      if (!mask[h]) continue;
      void'(idscp_dv_pkg::idscp_report::check(
          marks[h].size() == Passes,
          "ipc",
          $sformatf(
              "hart %0d: %0d passes seen", h + 1, marks[h].size())
      ));
      void'(idscp_dv_pkg::idscp_report::check(
          env.sys.img.read(
              bufa + 64, 4
          ) == crc32(
              env.sys, bufa
          ),
          "crc",
          $sformatf(
              "hart %0d CRC 0x%08h, expected 0x%08h",
              h + 1,
              env.sys.img.read(
                  bufa + 64, 4
              ),
              crc32(
                  env.sys, bufa
              ))
      ));
      if (marks[h].size() >= 2) begin
        if (marks[h][0] > w0) w0 = marks[h][0];
        if (marks[h][marks[h].size()-1] < w1) w1 = marks[h][marks[h].size()-1];
      end
    end
    n = 0;
    foreach (rec_cycle[i]) if (rec_cycle[i] > w0 && rec_cycle[i] <= w1) n++;
    ipc = (w1 > w0) ? real'(n) / real'(w1 - w0) : 0.0;
    idscp_dv_pkg::idscp_report::info("ipc", $sformatf(
                                     "window cycles %0d..%0d: %0d instructions", w0, w1, n));
  endtask

  initial begin
    real ipc1;
    real ipc4;
    tb.rst_n = 1'b0;
    measure(8'b0001, ipc1);
    $display("IPC 1-hart %0.3f", ipc1);
    void'(idscp_dv_pkg::idscp_report::check(
        ipc1 >= Target1, "ipc", $sformatf("IPC 1-hart %0.3f below the target %0.2f", ipc1, Target1)
    ));
    if (N >= 4) begin
      measure(8'b1111, ipc4);
      $display("IPC 4-hart %0.3f", ipc4);
      void'(idscp_dv_pkg::idscp_report::check(
          ipc4 >= Target4,
          "ipc",
          $sformatf(
              "IPC 4-hart %0.3f below the target %0.2f", ipc4, Target4)
      ));
    end else begin
      idscp_dv_pkg::idscp_report::error("ipc", "the four-hart figure needs four compute harts");
    end
    idscp_dv_pkg::idscp_report::final_verdict();
    $finish;
  end

endmodule
