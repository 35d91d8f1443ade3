// idscp_ram_macro_1p: one tile of an ASAP7 one-port SRAM macro, selected by table index.
// Function: instantiates macro Sel of idscp_ram_macro_pkg (same order as the table) with the
// wrapper's port names. ce_i enables an access, we_i selects a write (no write mask); read data
// appears on rdata_o after the rising edge of a read; a write also updates rdata_o (macro
// behaviour), and rdata_o is undefined after a cycle without access. Used by idscp_ram_1p only
// when IDSCP_ASAP7_MACROS is defined; elsewhere it is never instantiated.
// Latency: one cycle.
`include "idscp_assert.svh"

module idscp_ram_macro_1p #(
    parameter int unsigned Sel = 0,
    localparam int unsigned MacroWidth = idscp_ram_macro_pkg::Macro1pWidth[Sel],
    localparam int unsigned MacroAddrWidth = $clog2(idscp_ram_macro_pkg::Macro1pDepth[Sel])
) (
    // Clock
    input  logic                      clk_i,
    // Access: enable, write, address, data
    input  logic                      ce_i,
    input  logic                      we_i,
    input  logic [MacroAddrWidth-1:0] addr_i,
    input  logic [    MacroWidth-1:0] wdata_i,
    output logic [    MacroWidth-1:0] rdata_o
);

  `IDSCP_STATIC_ASSERT(g_sel_check, Sel < idscp_ram_macro_pkg::NumMacros1p,
                       "idscp_ram_macro_1p: macro index out of range")

  // Generate case in the order of the macro table.
  case (Sel)
    0: begin : g_fakeram7_2048x39
      fakeram7_2048x39 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    1: begin : g_fakeram7_256x32
      fakeram7_256x32 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    2: begin : g_fakeram7_256x34
      fakeram7_256x34 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    3: begin : g_fakeram7_128x64
      fakeram7_128x64 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    4: begin : g_fakeram7_256x256
      fakeram7_256x256 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    5: begin : g_fakeram7_64x256
      fakeram7_64x256 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    6: begin : g_fakeram7_64x21
      fakeram7_64x21 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    7: begin : g_fakeram7_64x25
      fakeram7_64x25 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    8: begin : g_fakeram7_64x28
      fakeram7_64x28 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    9: begin : g_fakeram_256x64
      fakeram_256x64 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    10: begin : g_fakeram_256x128
      fakeram_256x128 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    11: begin : g_fakeram_32x46
      fakeram_32x46 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    12: begin : g_fakeram_512x8
      fakeram_512x8 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    13: begin : g_fakeram_64x20
      fakeram_64x20 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    14: begin : g_fakeram_64x22
      fakeram_64x22 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    default:
    begin : g_none
    end
  endcase

  `IDSCP_ASSERT_KNOWN(CtrlKnown, {ce_i, we_i}, clk_i, 1'b1)
  `IDSCP_ASSERT_KNOWN(AddrKnown, ce_i ? addr_i : '0, clk_i, 1'b1)

endmodule
