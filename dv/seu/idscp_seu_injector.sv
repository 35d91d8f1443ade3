// idscp_seu_injector: single-event-upset injector of the top-level SEU bench. Performs the
// upsets that a test requests through idscp_seu_ctrl, with the generated cases of
// idscp_seu_cases.svh (one per target of the target list, built into build/seu/ by
// dv/seu/gen_seu_targets.py from the Yosys netlist of idscp_top; SEU_DUT names the DUT
// instance):
//   - a whole packed flop variable is forced to its value with the bit inverted for one clk_core
//     cycle, from 0.1 ns after a rising edge to 0.1 ns before the next, then released: the
//     variable keeps the inverted bit until its next load (a flop with its enable low keeps it);
//   - a field or element of a flop variable, a flop array and a protected array word get the bit
//     inverted by a hierarchical write at the same time (Verilator 5.052 gives an unpacked
//     element its pre-force value back at release).
// Ordering: a request raised in cycle c is performed 0.1 ns after the rising edge that ends c.
// Array watch: at every falling edge (the RAM ports are stable then) the ports of the upset
// word are sampled: a read before the first write counts in reads, a write sets overwritten
// (in a cycle with both, the read comes first: it returns the old word). EMU intake: every
// valid event on the EMU's event ports is counted by source at the falling edge.
`ifndef SEU_DUT
`define SEU_DUT tb_seu_tests.u_tb.u_dut
`endif

module idscp_seu_injector (
    input logic clk_i
);

  import idscp_seu_pkg::*;

  localparam realtime EdgeDelay = 0.1ns;

  `include "idscp_seu_cases.svh"

  initial begin
    bit found;
    forever begin
      @(posedge clk_i);
      if (idscp_seu_ctrl::req) begin
        #(EdgeDelay);
        seu_flip(idscp_seu_ctrl::target, idscp_seu_ctrl::bit_idx, idscp_seu_ctrl::word, found);
        idscp_seu_ctrl::found = found;
        idscp_seu_ctrl::req   = 1'b0;
        idscp_seu_ctrl::done  = 1'b1;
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
    bit rd, wr;
    if (idscp_seu_ctrl::watch && idscp_seu_ctrl::done && !idscp_seu_ctrl::overwritten) begin
      seu_access(idscp_seu_ctrl::target, idscp_seu_ctrl::word, rd, wr);
      if (rd) idscp_seu_ctrl::reads++;
      if (wr) idscp_seu_ctrl::overwritten = 1'b1;
    end
    for (int p = 0; p < idscp_pkg::NumErrPorts; p++) begin
      if (`SEU_DUT.u_periph.u_emu.events_i[p].valid === 1'b1) begin
        idscp_seu_ctrl::emu_events[int'(`SEU_DUT.u_periph.u_emu.events_i[p].src)%16]++;
      end
    end
  end

endmodule
