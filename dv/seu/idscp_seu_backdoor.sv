// idscp_seu_backdoor: back-door TCM load of the SEU bench (doc/seu.rst, "Boot").
// On idscp_seu_ctrl::bd_req, 0.1 ns after a rising clk_core edge (between the reset release and
// the boot release):
//   - bd_compare = 0: writes every codeword of idscp_seu_ctrl::bd_word into the ITCM lane and
//     DTCM bank RAMs and clears the busy flag of each RAM's init engine, so that the TCM reports
//     init done at the next edge: the state the init engine and the image load through the AXI
//     subordinate leave (the test builds bd_word from the same images, unwritten words zero);
//   - bd_compare = 1: compares every RAM word with bd_word and counts the differences
//     (bd_mismatches, the first in bd_first): run after the load through the AXI subordinate, it
//     shows that the back door writes what that load writes.
// The RAMs are the behavioural arrays of idscp_ram_1p (the SEU bench has no ASAP7 macros).
`ifndef SEU_DUT
`define SEU_DUT tb_seu_tests.u_tb.u_dut
`endif

module idscp_seu_backdoor (
    input logic clk_i
);

  import idscp_seu_pkg::*;

  localparam realtime EdgeDelay = 0.1ns;
  localparam int unsigned CodeW = idscp_seu_ctrl::CodeW;

  // A RAM word that differs from the back door's codeword (compare mode).
  function automatic void mismatch(int unsigned r, int unsigned i, logic [CodeW-1:0] held);
    if (idscp_seu_ctrl::bd_mismatches == 0) begin
      idscp_seu_ctrl::bd_first = $sformatf(
          "RAM %0d word %0d holds %010h, the back door writes %010h",
          r,
          i,
          held,
          idscp_seu_ctrl::bd_word[r][i]
      );
    end
    idscp_seu_ctrl::bd_mismatches++;
  endfunction

  // Every word of RAM r (the array at path below the DUT): written, or compared.
  `define SEU_BD_RAM(r, path)                                                                 \
    for (int unsigned i = 0; i < idscp_seu_ctrl::bd_word[r].size(); i++) begin               \
      if (!compare) `SEU_DUT.path[i] = idscp_seu_ctrl::bd_word[r][i];                         \
      else if (`SEU_DUT.path[i] !== idscp_seu_ctrl::bd_word[r][i])                            \
        mismatch(r, i, `SEU_DUT.path[i]);                                                     \
    end

  task automatic transfer(bit compare);
    `SEU_BD_RAM(0, u_tcm.u_itcm.gen_lane[0].u_ram.g_flops.mem_q)
    `SEU_BD_RAM(1, u_tcm.u_itcm.gen_lane[1].u_ram.g_flops.mem_q)
    `SEU_BD_RAM(2, u_tcm.gen_dtcm_bank[0].u_bank.gen_lane[0].u_ram.g_flops.mem_q)
    `SEU_BD_RAM(3, u_tcm.gen_dtcm_bank[1].u_bank.gen_lane[0].u_ram.g_flops.mem_q)
    if (!compare) begin
      `SEU_DUT.u_tcm.u_itcm.init_busy_q = 1'b0;
      `SEU_DUT.u_tcm.gen_dtcm_bank[0].u_bank.init_busy_q = 1'b0;
      `SEU_DUT.u_tcm.gen_dtcm_bank[1].u_bank.init_busy_q = 1'b0;
    end
  endtask

  `undef SEU_BD_RAM

  initial begin
    forever begin
      @(posedge clk_i);
      if (idscp_seu_ctrl::bd_req) begin
        #(EdgeDelay);
        if (idscp_seu_ctrl::bd_compare) begin
          idscp_seu_ctrl::bd_mismatches = 0;
          idscp_seu_ctrl::bd_first = "";
        end
        transfer(idscp_seu_ctrl::bd_compare);
        idscp_seu_ctrl::bd_req  = 1'b0;
        idscp_seu_ctrl::bd_done = 1'b1;
      end
    end
  end

endmodule
