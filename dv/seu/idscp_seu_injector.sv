// idscp_seu_injector: single-event-upset injector of the top-level SEU bench. Performs the
// upsets that a test requests through idscp_seu_ctrl, with the generated cases of
// idscp_seu_cases.svh (one per target of the samples, built into build/seu/ by
// dv/seu/gen_seu_targets.py from the Yosys netlist of idscp_top; SEU_DUT names the DUT
// instance):
//   - a whole packed flop variable is forced to its value with the bit inverted for one clk_core
//     cycle, from 0.1 ns after a rising edge to 0.1 ns before the next, then released: the
//     variable keeps the inverted bit until its next load (a flop with its enable low keeps it);
//   - a field or element of a flop variable, a flop array and a protected array word get the bit
//     inverted by a hierarchical write at the same time (Verilator 5.052 gives an unpacked
//     element its pre-force value back at release).
// Ordering: a request raised in cycle c is performed 0.1 ns after the rising edge that ends c;
// the upset's cycle is the cycle that edge starts (a read captured at its end sees the upset).
// Array upsets: at every falling edge (ports and check signals are stable then) the generated
// seu_check tells whether the array's check examines the upset bit in this cycle and how many
// cycles earlier the array read it examined took place; seu_write whether the word's protection
// group is replaced at the coming edge, and seu_line_valid whether the bit's cache line is valid
// (until the write: seen_invalid, fill_unwritten of idscp_seu_ctrl). A check counts when its read
// came after the upset and no later than the first overwrite (a read in the cycle of a write
// returns the old word); checks are still sampled for MaxCheckLat cycles after that write. EMU
// intake: every valid event on the EMU's event ports is counted by source at the falling edge.
// Interrupt lines: at every falling edge the line vector {reset request of the watchdog, interrupt
// lines of compute harts N..1, interrupt lines of the control core} (each hart's hart_irq_t: bit 0
// is local interrupt 0, the EMU's line of the control core) is compared with its value at the
// previous falling edge and every rise is counted (the watchdog's clk_aon output is slower than the
// sampling clock).
// Assertions: the DUT's assertions are turned off with the upset ($assertoff of the DUT instance)
// and on again on request (idscp_seu_ctrl::asserts_on, at the start of the next run).
`ifndef SEU_DUT
`define SEU_DUT tb_seu_tests.u_tb.u_dut
`endif

module idscp_seu_injector (
    input logic clk_i
);

  import idscp_seu_pkg::*;

  localparam realtime EdgeDelay = 0.1ns;
  // Longest delay from an array read to its check (the D-cache's W-stage decode).
  localparam int unsigned MaxCheckLat = 3;

  function automatic longint unsigned seu_mix(longint unsigned h, longint unsigned v);
    return idscp_seu_ctrl::mix(h, v);
  endfunction

  `include "idscp_seu_cases.svh"

  longint unsigned cyc = 0;

  localparam int unsigned NumIrqLines = $bits(
      `SEU_DUT.u_periph.cc_irq_o
  ) + $bits(
      `SEU_DUT.u_periph.cmp_irq_o
  ) + 1;
  logic [NumIrqLines-1:0] irq_now;
  logic [NumIrqLines-1:0] irq_prev = '0;

  initial begin
    if (NumIrqLines > idscp_seu_ctrl::MaxIrqLines) begin
      $fatal(1, "idscp_seu_injector: %0d interrupt lines, at most %0d counted", NumIrqLines,
             idscp_seu_ctrl::MaxIrqLines);
    end
    idscp_seu_ctrl::irq_lines = NumIrqLines;
    idscp_seu_ctrl::hash_on   = SeuStateHashOn;
  end

  always @(posedge clk_i) cyc <= cyc + 1;

  initial begin
    bit found;
    forever begin
      @(posedge clk_i);
      if (idscp_seu_ctrl::req) begin
        #(EdgeDelay);
        // Assertions off first: an upset may break an immediate assertion while it is forced.
        $assertoff(0, `SEU_DUT);
        seu_flip(idscp_seu_ctrl::target, idscp_seu_ctrl::bit_idx, idscp_seu_ctrl::word, found);
        idscp_seu_ctrl::found = found;
        idscp_seu_ctrl::upset_cycle = cyc;
        idscp_seu_ctrl::req = 1'b0;
        idscp_seu_ctrl::done = 1'b1;
      end
      if (idscp_seu_ctrl::asserts_on) begin
        $asserton(0, `SEU_DUT);
        idscp_seu_ctrl::asserts_on = 1'b0;
      end
      if (idscp_seu_ctrl::query) begin
        #(EdgeDelay);
        idscp_seu_ctrl::line_valid =
            seu_line_valid(idscp_seu_ctrl::target, idscp_seu_ctrl::word, idscp_seu_ctrl::bit_idx);
        idscp_seu_ctrl::query = 1'b0;
      end
      if (idscp_seu_ctrl::restore) begin
        #(EdgeDelay);
        if (idscp_seu_ctrl::watch && !idscp_seu_ctrl::overwritten) begin
          seu_flip(idscp_seu_ctrl::target, idscp_seu_ctrl::bit_idx, idscp_seu_ctrl::word, found);
        end
        idscp_seu_ctrl::watch   = 1'b0;
        idscp_seu_ctrl::restore = 1'b0;
      end
    end
  end

  always @(negedge clk_i) begin
    bit chk;
    bit wr;
    int unsigned lat;
    longint unsigned rd_cyc;
    if (idscp_seu_ctrl::watch && idscp_seu_ctrl::done) begin
      if (!idscp_seu_ctrl::overwritten || (cyc <= idscp_seu_ctrl::write_cycle + MaxCheckLat)) begin
        seu_check(idscp_seu_ctrl::target, idscp_seu_ctrl::word, idscp_seu_ctrl::bit_idx, chk, lat);
        rd_cyc = cyc - lat;
        if (chk && (rd_cyc >= idscp_seu_ctrl::upset_cycle) &&
            (!idscp_seu_ctrl::overwritten || (rd_cyc <= idscp_seu_ctrl::write_cycle))) begin
          idscp_seu_ctrl::checks++;
          if (!idscp_seu_ctrl::checked) begin
            idscp_seu_ctrl::checked = 1'b1;
            idscp_seu_ctrl::check_cycle = rd_cyc;
          end
        end
      end
      // The line's valid bit until the write (the state of this cycle; the write below is the
      // one at the coming edge).
      if (!idscp_seu_ctrl::overwritten) begin
        if (!seu_line_valid(
                idscp_seu_ctrl::target, idscp_seu_ctrl::word, idscp_seu_ctrl::bit_idx
            )) begin
          idscp_seu_ctrl::seen_invalid = 1'b1;
        end else if (idscp_seu_ctrl::seen_invalid) begin
          idscp_seu_ctrl::fill_unwritten = 1'b1;
        end
      end
      if (!idscp_seu_ctrl::overwritten) begin
        seu_write(idscp_seu_ctrl::target, idscp_seu_ctrl::word, idscp_seu_ctrl::bit_idx, wr);
        if (wr) begin
          idscp_seu_ctrl::overwritten = 1'b1;
          idscp_seu_ctrl::write_cycle = cyc;
        end
      end
    end
    for (int p = 0; p < idscp_pkg::NumErrPorts; p++) begin
      if (`SEU_DUT.u_periph.u_emu.events_i[p].valid === 1'b1) begin
        idscp_seu_ctrl::emu_events[int'(`SEU_DUT.u_periph.u_emu.events_i[p].src)]++;
      end
    end
    irq_now = {
      `SEU_DUT.u_periph.wdt_reset_req_o, `SEU_DUT.u_periph.cmp_irq_o, `SEU_DUT.u_periph.cc_irq_o
    };
    for (int unsigned i = 0; i < NumIrqLines; i++) begin
      if (irq_now[i] === 1'b1 && irq_prev[i] !== 1'b1) idscp_seu_ctrl::irq_edges[i]++;
    end
    irq_prev = irq_now;
    // State hash, after this edge's samples (the same point in every run).
    if (idscp_seu_ctrl::hash_req) begin
      logic [255:0] irq_wide;
      longint unsigned h;
      irq_wide = 256'(irq_prev);
      h = seu_state_hash();
      for (int unsigned k = 0; k < NumIrqLines; k += 64) h = seu_mix(h, irq_wide[k+:64]);
      idscp_seu_ctrl::hash_val = h;
      idscp_seu_ctrl::settled = idscp_seu_ctrl::done && (cyc > idscp_seu_ctrl::upset_cycle + 1) &&
          (!idscp_seu_ctrl::watch || (idscp_seu_ctrl::overwritten &&
                                      (cyc > idscp_seu_ctrl::write_cycle + MaxCheckLat)));
      idscp_seu_ctrl::hash_req = 1'b0;
    end
  end

endmodule
