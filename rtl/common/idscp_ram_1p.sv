// idscp_ram_1p: synchronous one-port RAM wrapper, no write mask.
// Function: req_i && we_i writes wdata_i at addr_i; req_i && !we_i reads addr_i. Read data is
// valid on rdata_o in the cycle after the read request and is held until the next read; a write
// does not change rdata_o.
// Implementation: a behavioural array (flops or inferred memory). With IDSCP_ASAP7_MACROS defined,
// arrays of more than FlopArrayMaxBits bits are built from tiles of the cheapest ASAP7 one-port
// macro (idscp_ram_macro_pkg); the last read's row is registered to select the tile output, and
// a hold register keeps the read data across later writes and idle cycles. The simulation model
// powers up with random contents.
// Latency: one cycle from read request to read data.
`include "idscp_assert.svh"

module idscp_ram_1p #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 256,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    // Clock and reset (the reset clears the read-tracking registers of the macro mapping)
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // Access: request, write, address, write data
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    // Read data of the last read
    output logic [    Width-1:0] rdata_o
);

  `IDSCP_STATIC_ASSERT(g_width_check, Width >= 1, "idscp_ram_1p: Width must be at least 1")
  `IDSCP_STATIC_ASSERT(g_depth_check, Depth >= 2, "idscp_ram_1p: Depth must be at least 2")

`ifdef IDSCP_ASAP7_MACROS
  localparam bit UseMacros = (Width * Depth) > idscp_ram_macro_pkg::FlopArrayMaxBits;
`else
  localparam bit UseMacros = 1'b0;
`endif

  if (UseMacros) begin : g_macro
    localparam int unsigned Sel = idscp_ram_macro_pkg::select_1p(Width, Depth);
    `IDSCP_STATIC_ASSERT(g_macro_check, Sel < idscp_ram_macro_pkg::NumMacros1p,
                         "idscp_ram_1p: no ASAP7 macro fits this array")
    localparam int unsigned MacroWidth = idscp_ram_macro_pkg::Macro1pWidth[Sel];
    localparam int unsigned MacroDepth = idscp_ram_macro_pkg::Macro1pDepth[Sel];
    localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
    localparam int unsigned Cols = idscp_ram_macro_pkg::ceil_div(Width, MacroWidth);
    localparam int unsigned Rows = idscp_ram_macro_pkg::ceil_div(Depth, MacroDepth);
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PadWidth = Cols * MacroWidth;

    logic [MacroAddrWidth-1:0] macro_addr;
    logic [      RowWidth-1:0] row;
    logic [      RowWidth-1:0] rd_row_q;
    logic                      rd_valid_q;
    logic [      PadWidth-1:0] wdata_pad;
    logic [      PadWidth-1:0] row_rdata    [Rows];
    logic [         Width-1:0] macro_rdata;
    logic [         Width-1:0] rdata_hold_q;

    // Address split: low bits address inside a macro, high bits select the row of macros.
    if (Rows > 1) begin : g_rows
      assign macro_addr = addr_i[MacroAddrWidth-1:0];
      assign row        = addr_i[AddrWidth-1:MacroAddrWidth];
    end else begin : g_one_row
      assign macro_addr = MacroAddrWidth'(addr_i);
      assign row        = '0;
    end

    assign wdata_pad = PadWidth'(wdata_i);

    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Cols; c++) begin : g_col
        idscp_ram_macro_1p #(
            .Sel(Sel)
        ) u_tile (
            .clk_i  (clk_i),
            .ce_i   (req_i && (row == RowWidth'(r))),
            .we_i   (we_i),
            .addr_i (macro_addr),
            .wdata_i(wdata_pad[c*MacroWidth+:MacroWidth]),
            .rdata_o(row_rdata[r][c*MacroWidth+:MacroWidth])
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
        rd_valid_q <= req_i && !we_i;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_row_q <= '0;
      end else if (req_i && !we_i) begin
        rd_row_q <= row;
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
      if (req_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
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

  `IDSCP_ASSERT_KNOWN(CtrlKnown, req_i ? we_i : 1'b0, clk_i, 1'b1)
  `IDSCP_ASSERT(AddrInRange, req_i |-> (32'(addr_i) < Depth), clk_i, 1'b1)

endmodule
