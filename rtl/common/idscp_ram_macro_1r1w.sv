// idscp_ram_macro_1r1w: one tile of an ASAP7 one-read one-write register-file macro.
// Function: instantiates macro Sel of idscp_ram_macro_pkg (same order as the table) with the
// wrapper's port names; both ports on clk_i, the write mask tied to all ones. Read data appears
// on rdata_o after the rising edge of a read. Used by idscp_ram_1r1w only when
// IDSCP_ASAP7_MACROS is defined; elsewhere it is never instantiated.
// Latency: one cycle.
`include "idscp_assert.svh"

module idscp_ram_macro_1r1w #(
    parameter int unsigned Sel = 0,
    localparam int unsigned MacroWidth = idscp_ram_macro_pkg::Macro1r1wWidth[Sel],
    localparam int unsigned MacroAddrWidth = $clog2(idscp_ram_macro_pkg::Macro1r1wDepth[Sel])
) (
    // Clock
    input  logic                      clk_i,
    // Read port
    input  logic                      re_i,
    input  logic [MacroAddrWidth-1:0] raddr_i,
    output logic [    MacroWidth-1:0] rdata_o,
    // Write port
    input  logic                      we_i,
    input  logic [MacroAddrWidth-1:0] waddr_i,
    input  logic [    MacroWidth-1:0] wdata_i
);

  `IDSCP_STATIC_ASSERT(g_sel_check, Sel < idscp_ram_macro_pkg::NumMacros1r1w,
                       "idscp_ram_macro_1r1w: macro index out of range")

  // Generate case in the order of the macro table.
  case (Sel)
    0: begin : g_fakeregfile_128x64
      fakeregfile_128x64 u_macro (
          .rclk     (clk_i),
          .ren_in   (re_i),
          .raddr_in (raddr_i),
          .rdata_out(rdata_o),
          .wclk     (clk_i),
          .wen_in   (we_i),
          .waddr_in (waddr_i),
          .wdata_in (wdata_i),
          .wmask_in ({MacroWidth{1'b1}})
      );
    end
    1: begin : g_fakeregfile_64x64
      fakeregfile_64x64 u_macro (
          .rclk     (clk_i),
          .ren_in   (re_i),
          .raddr_in (raddr_i),
          .rdata_out(rdata_o),
          .wclk     (clk_i),
          .wen_in   (we_i),
          .waddr_in (waddr_i),
          .wdata_in (wdata_i),
          .wmask_in ({MacroWidth{1'b1}})
      );
    end
    2: begin : g_fakeregfile_32x46
      fakeregfile_32x46 u_macro (
          .rclk     (clk_i),
          .ren_in   (re_i),
          .raddr_in (raddr_i),
          .rdata_out(rdata_o),
          .wclk     (clk_i),
          .wen_in   (we_i),
          .waddr_in (waddr_i),
          .wdata_in (wdata_i),
          .wmask_in ({MacroWidth{1'b1}})
      );
    end
    default:
    begin : g_none
    end
  endcase

  `IDSCP_ASSERT_KNOWN(CtrlKnown, {re_i, we_i}, clk_i, 1'b1)
  `IDSCP_ASSERT_KNOWN(AddrKnown, {re_i ? raddr_i : '0, we_i ? waddr_i : '0}, clk_i, 1'b1)

endmodule
