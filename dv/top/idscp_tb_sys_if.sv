// idscp_tb_sys_if: clocks, resets, straps and SoC-side status outputs of idscp_top.
// The environment drives resets and straps; clocks come from the harness.
interface idscp_tb_sys_if (
    input logic clk_core,
    input logic clk_aon
);

  logic        rst_core_n;
  logic        rst_aon_n;
  logic        test_en;
  logic [31:0] boot_addr;
  logic        boot_hold;
  logic        err_uncorrected;
  logic        err_fatal;
  logic        wdt_reset_req;

  clocking cb @(posedge clk_core);
    default input #1step;
    input rst_core_n;
    input err_uncorrected;
    input err_fatal;
  endclocking

endinterface
