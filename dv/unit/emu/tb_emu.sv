// tb_emu: unit test of the error management unit idscp_emu_top, written from the EMU unit
// chapter (doc/units/emu.rst) and the EMU and error-injection tables of the register chapter.
// The bench (idscp_emu_bench) drives every input at the falling clock edge and compares, in
// every cycle, every output with the reference model dv/ref/idscp_ref_emu.sv advanced with the
// chapter's timing: register responses (valid one cycle after the request, error, rdata),
// inj_o, irq_o, err_uncorrected_o, err_fatal_o, voter_err_o, and rb/inj ready (always 1). As
// in the complex, voter_err_o is fed back into events_i[ERR_PORT_EMU_VOTER].
// Phases (idscp_emu_test): reset values for every master; the whole 4 KB of both blocks read by
// every master and written by every master (holes, read-only registers, writes of masters other
// than the control core, byte addresses, strobes); the latency from events_i to a record read
// back as valid and to irq_o, measured on the design and checked against the chapter (2 cycles)
// and the budget (at most 2); sixteen same-cycle events into one bank and events spread over
// several banks; overwrite by severity and overflow; counter thresholds and saturation; W1C
// clears and count writes in the cycle of an event or increment; B_CTRL enables and the error
// outputs; injection registers armed, done, self-clearing, re-armed in the done cycle, writes by
// other masters; then random traffic (events on random ports with random sources and
// severities, register reads and writes of every master, injection traffic, done pulses on
// armed arrays) with resets under traffic; the record sequence number and stale clears (a clear
// after an event landed between read and clear, the same-cycle cases, 260 changes of a record,
// EMU_STALE_CLEARS), 7-bit injection bit indices (64, 65, 127, byte strobes), and one-copy
// upsets of the triplicated registers (idscp_emu_upset_paths.svh; also under random traffic).
// Readings of the chapter taken here:
// * The block decodes addr[11:2] only; the bench drives full addresses inside the block.
// * The register chapter lists 0x804..0xFFF as holes; the unit chapter also lists 0x40 * B ..
//   0x7FF; both are checked as error responses.
// * inj_done_i is driven only while the array's control is armed (the chapter's assertion).
// * "Reads by any master are answered" (injection block): a read by the compute master is
//   answered with the register value and no error.
// * The bench drives the clears with the sequence number the model holds for the bank (the
//   number firmware would have read) or, for the stale cases, another one.
// Checks are counted per category and printed; a category without any check, a coverage point
// never hit, or any mismatch fails the test. Concurrent assertions below check the handshake.
`include "idscp_tb_cfg.svh"

module tb_emu;

  import idscp_emu_tb_pkg::*;

  localparam int unsigned MaxCycles = 400_000;
  localparam int unsigned HalfPeriod = 5;

  idscp_emu_if u_if ();

  // The complex feeds the unit's voter event back into its own port ERR_PORT_EMU_VOTER
  // (idscp_periph); the bench does the same, and its stimulus never drives that port.
  idscp_pkg::err_event_t [idscp_pkg::NumErrPorts-1:0] dut_events;

  always_comb begin
    dut_events = u_if.events;
    dut_events[idscp_pkg::ERR_PORT_EMU_VOTER] = u_if.voter_err;
  end

  idscp_emu_top #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i            (u_if.clk),
      .rst_ni           (u_if.rst_n),
      .events_i         (dut_events),
      .rb_req_valid_i   (u_if.rb_req_valid),
      .rb_req_ready_o   (u_if.rb_req_ready),
      .rb_req_i         (u_if.rb_req),
      .rb_rsp_valid_o   (u_if.rb_rsp_valid),
      .rb_rsp_o         (u_if.rb_rsp),
      .inj_req_valid_i  (u_if.inj_req_valid),
      .inj_req_ready_o  (u_if.inj_req_ready),
      .inj_req_i        (u_if.inj_req),
      .inj_rsp_valid_o  (u_if.inj_rsp_valid),
      .inj_rsp_o        (u_if.inj_rsp),
      .inj_o            (u_if.inj),
      .inj_done_i       (u_if.inj_done),
      .irq_o            (u_if.irq),
      .err_uncorrected_o(u_if.err_uncorrected),
      .err_fatal_o      (u_if.err_fatal),
      .voter_err_o      (u_if.voter_err)
  );

  // ------------------------------------------------------------------------------ upsets
  // One upset: from the falling edge at which the bench requests it, copy upset_copy of
  // register upset_reg (idscp_emu_upset_paths.svh) holds its value with one bit inverted; it is
  // released at the next rising edge, where every copy loads the voted next state. The copies
  // thus disagree at exactly one rising edge.
  localparam int unsigned VB = idscp_pkg::emu_bank_of(Cfg, idscp_pkg::ERR_SRC_EMU_VOTER);
  logic [1023:0] upset_val;

  `define IDSCP_EMU_UPSET_COPY(PATH, COPY) \
  begin \
    upset_val = '0; \
    upset_val[$bits(u_dut.PATH.COPY)-1:0] = u_dut.PATH.COPY; \
    upset_val[bit_idx % $bits(u_dut.PATH.COPY)] = ~upset_val[bit_idx % $bits(u_dut.PATH.COPY)]; \
    force u_dut.PATH.COPY = upset_val[$bits(u_dut.PATH.COPY)-1:0]; \
    @(posedge u_if.clk); \
    release u_dut.PATH.COPY; \
  end

  `define IDSCP_EMU_UPSET_REG(IDX, KIND, PATH) \
  IDX: begin \
    case (copy) \
      0: `IDSCP_EMU_UPSET_COPY(PATH, copy_a_q) \
      1: `IDSCP_EMU_UPSET_COPY(PATH, copy_b_q) \
      default: `IDSCP_EMU_UPSET_COPY(PATH, copy_c_q) \
    endcase \
  end

  task automatic inject(int unsigned idx, int unsigned copy, int unsigned bit_idx);
    case (idx)
      `include "idscp_emu_upset_paths.svh"
      default: idscp_dv_pkg::idscp_report::fatal("tb_emu", "upset register out of range");
    endcase
  endtask

  `undef IDSCP_EMU_UPSET_REG
  `undef IDSCP_EMU_UPSET_COPY

  always @(u_if.upset_stb) inject(u_if.upset_reg, u_if.upset_copy, u_if.upset_bit);

  initial u_if.clk = 1'b0;
  always #(HalfPeriod) u_if.clk = ~u_if.clk;
  initial u_if.rst_n = 1'b0;

  int unsigned n_cycles = 0;
  always @(posedge u_if.clk) begin
    n_cycles <= n_cycles + 1;
    if (n_cycles > MaxCycles) idscp_dv_pkg::idscp_report::fatal("tb_emu", "cycle watchdog");
  end

  // ------------------------------------------------------------------------------ assertions
  // Exactly one response, one cycle after each accepted request, on both ports.
  a_rb_rsp_after_req :
  assert property (@(posedge u_if.clk) disable iff (!u_if.rst_n)
                   (u_if.rb_req_valid && u_if.rb_req_ready) |=> u_if.rb_rsp_valid);
  a_rb_rsp_only_after_req :
  assert property (@(posedge u_if.clk) disable iff (!u_if.rst_n)
                   !(u_if.rb_req_valid && u_if.rb_req_ready) |=> !u_if.rb_rsp_valid);
  a_inj_rsp_after_req :
  assert property (@(posedge u_if.clk) disable iff (!u_if.rst_n)
                   (u_if.inj_req_valid && u_if.inj_req_ready) |=> u_if.inj_rsp_valid);
  a_inj_rsp_only_after_req :
  assert property (@(posedge u_if.clk) disable iff (!u_if.rst_n)
                   !(u_if.inj_req_valid && u_if.inj_req_ready) |=> !u_if.inj_rsp_valid);
  // Responses carry rdata 0 with an error.
  a_rb_err_rdata0 :
  assert property (@(posedge u_if.clk) disable iff (!u_if.rst_n)
                   (u_if.rb_rsp_valid && u_if.rb_rsp.error) |-> (u_if.rb_rsp.rdata == '0));
  // The bench drives a done pulse only for an armed array.
  a_done_only_armed :
  assert property (@(posedge u_if.clk) disable iff (!u_if.rst_n)
                   (u_if.inj_done & ~inj_armed()) == '0);
  // Outputs are known out of reset.
  a_outputs_known :
  assert property (@(posedge u_if.clk) disable iff (!u_if.rst_n) !$isunknown(
      {
        u_if.voter_err,
        u_if.irq,
        u_if.err_uncorrected,
        u_if.err_fatal,
        u_if.rb_rsp_valid,
        u_if.inj_rsp_valid,
        u_if.inj
      }
  ));

  function automatic logic [NumInj-1:0] inj_armed();
    logic [NumInj-1:0] a;
    for (int k = 0; k < NumInj; k++) a[k] = u_if.inj[k].armed;
    return a;
  endfunction

  // ------------------------------------------------------------------------------ test
  initial begin
    idscp_emu_checks chk;
    idscp_emu_bench  bench;
    idscp_emu_test   test;
    chk = new("emu");
    foreach (Categories[i]) chk.require_category(Categories[i]);
    foreach (CoverPoints[i]) chk.require_cover(CoverPoints[i]);
    bench = new(u_if, chk);
    test  = new(bench, chk);
    test.run();
    test.finish();
    $finish;
  end

  localparam string Categories[16] = '{
      "ready",
      "rsp_valid",
      "rsp_error",
      "rsp_rdata",
      "inj_rsp_valid",
      "inj_rsp_error",
      "inj_rsp_rdata",
      "inj_o",
      "irq",
      "err_uncorrected",
      "err_fatal",
      "latency",
      "latency_budget",
      "voter_event",
      "upset_voter_once",
      "upset_voter_record"
  };
  localparam string CoverPoints[35] = '{
      "same_cycle_one_bank",
      "same_cycle_8plus_one_bank",
      "same_cycle_several_banks",
      "event_meets_valid_record",
      "emu_hole_access",
      "emu_write_not_cc",
      "emu_read_not_cc",
      "clear_valid_meets_event",
      "clear_overflow_meets_event",
      "count_write_meets_increment",
      "inj_write_b0_meets_done",
      "inj_write_nob0_meets_done",
      "inj_write_not_cc",
      "inj_done",
      "count_saturates",
      "threshold_irq",
      "uncorrected_out",
      "fatal_out",
      "reset_under_traffic",
      "clear_matching",
      "clear_stale",
      "clear_matching_meets_event",
      "clear_stale_meets_event",
      "clear_stale_record_empty",
      "seq_wraps",
      "clear_stale_no_strobe2",
      "event_meets_overflowed_record",
      "upset_intake",
      "upset_record",
      "upset_control",
      "upset_counter",
      "upset_sequence",
      "upset_injection",
      "upset_voter",
      "upset_loaded"
  };

endmodule
