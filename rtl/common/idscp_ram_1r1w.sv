// idscp_ram_1r1w: synchronous RAM wrapper with one read and one write port on one clock.
// Function: we_i writes wdata_i at waddr_i; re_i reads raddr_i. Read data is valid on rdata_o in
// the cycle after the read request and is held until the next read. A read of the address
// written in the same cycle returns the old data.
// Implementation: a behavioural array (flops or inferred memory). With IDSCP_ASAP7_MACROS defined,
// arrays of more than FlopArrayMaxBits bits are built from tiles of the cheapest ASAP7
// register-file macro (idscp_ram_macro_pkg); the last read's row is registered to select the
// tile output, and a hold register keeps the read data across idle cycles. The simulation model
// powers up with random contents.
// Latency: one cycle from read request to read data.
`include "idscp_assert.svh"

module idscp_ram_1r1w #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 256,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    // Clock and reset (the reset clears the read-tracking registers of the macro mapping)
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // Read port
    input  logic                 re_i,
    input  logic [AddrWidth-1:0] raddr_i,
    output logic [    Width-1:0] rdata_o,
    // Write port
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] waddr_i,
    input  logic [    Width-1:0] wdata_i
);

  `IDSCP_STATIC_ASSERT(g_width_check, Width >= 1, "idscp_ram_1r1w: Width must be at least 1")
  `IDSCP_STATIC_ASSERT(g_depth_check, Depth >= 2, "idscp_ram_1r1w: Depth must be at least 2")

`ifdef IDSCP_ASAP7_MACROS
  localparam bit UseMacros = (Width * Depth) > idscp_ram_macro_pkg::FlopArrayMaxBits;
`else
  localparam bit UseMacros = 1'b0;
`endif

  if (UseMacros) begin : g_macro
    localparam int unsigned Sel = idscp_ram_macro_pkg::select_1r1w(Width, Depth);
    `IDSCP_STATIC_ASSERT(g_macro_check, Sel < idscp_ram_macro_pkg::NumMacros1r1w,
                         "idscp_ram_1r1w: no ASAP7 macro fits this array")
    localparam int unsigned MacroWidth = idscp_ram_macro_pkg::Macro1r1wWidth[Sel];
    localparam int unsigned MacroDepth = idscp_ram_macro_pkg::Macro1r1wDepth[Sel];
    localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
    localparam int unsigned Cols = idscp_ram_macro_pkg::ceil_div(Width, MacroWidth);
    localparam int unsigned Rows = idscp_ram_macro_pkg::ceil_div(Depth, MacroDepth);
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PadWidth = Cols * MacroWidth;

    logic [MacroAddrWidth-1:0] macro_raddr;
    logic [MacroAddrWidth-1:0] macro_waddr;
    logic [      RowWidth-1:0] rrow;
    logic [      RowWidth-1:0] wrow;
    logic [      RowWidth-1:0] rd_row_q;
    logic                      rd_valid_q;
    logic [      PadWidth-1:0] wdata_pad;
    logic [      PadWidth-1:0] row_rdata    [Rows];
    logic [         Width-1:0] macro_rdata;
    logic [         Width-1:0] rdata_hold_q;

    if (Rows > 1) begin : g_rows
      assign macro_raddr = raddr_i[MacroAddrWidth-1:0];
      assign macro_waddr = waddr_i[MacroAddrWidth-1:0];
      assign rrow        = raddr_i[AddrWidth-1:MacroAddrWidth];
      assign wrow        = waddr_i[AddrWidth-1:MacroAddrWidth];
    end else begin : g_one_row
      assign macro_raddr = MacroAddrWidth'(raddr_i);
      assign macro_waddr = MacroAddrWidth'(waddr_i);
      assign rrow        = '0;
      assign wrow        = '0;
    end

    assign wdata_pad = PadWidth'(wdata_i);

    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Cols; c++) begin : g_col
        idscp_ram_macro_1r1w #(
            .Sel(Sel)
        ) u_tile (
            .clk_i  (clk_i),
            .re_i   (re_i && (rrow == RowWidth'(r))),
            .raddr_i(macro_raddr),
            .rdata_o(row_rdata[r][c*MacroWidth+:MacroWidth]),
            .we_i   (we_i && (wrow == RowWidth'(r))),
            .waddr_i(macro_waddr),
            .wdata_i(wdata_pad[c*MacroWidth+:MacroWidth])
        );
      end
    end

    // Read tracking: which row was read in the previous cycle (reset: after reset the read
    // data, undefined until the first read, comes from the hold register, not from an unknown
    // row).
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_valid_q <= 1'b0;
      end else begin
        rd_valid_q <= re_i;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_row_q <= '0;
      end else if (re_i) begin
        rd_row_q <= rrow;
      end
    end

    assign macro_rdata = row_rdata[rd_row_q][Width-1:0];

    always_ff @(posedge clk_i) begin
      if (rd_valid_q) begin
        rdata_hold_q <= macro_rdata;
      end
    end

    assign rdata_o = rd_valid_q ? macro_rdata : rdata_hold_q;

  end else begin : g_flops

    // The behavioural array has no read-tracking registers.
    logic unused_rst;
    assign unused_rst = rst_ni;

    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    // A plain always block: the simulation model's initial block also writes the array.
    always @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end

    // Reads see the array before this edge's write: old data on a same-address collision.
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_q <= mem_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;

`ifndef SYNTHESIS
    // Simulation model only: random power-up contents.
    localparam int unsigned RandWords = (Width + 31) / 32;
    initial begin
      logic [Width-1:0] rand_word;
      for (int unsigned i = 0; i < Depth; i++) begin
        rand_word = '0;
        for (int unsigned k = 0; k < RandWords; k++) begin
          rand_word = Width'({rand_word, 32'($urandom)});
        end
        mem_q[i] = rand_word;
      end
    end
`endif

  end

  `IDSCP_ASSERT_KNOWN(CtrlKnown, {re_i, we_i}, clk_i, 1'b1)
  `IDSCP_ASSERT(RaddrInRange, re_i |-> (32'(raddr_i) < Depth), clk_i, 1'b1)
  `IDSCP_ASSERT(WaddrInRange, we_i |-> (32'(waddr_i) < Depth), clk_i, 1'b1)

endmodule
