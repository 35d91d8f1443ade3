// fakeram7_64x25: bench model of the ASAP7 one-port SRAM macro fakeram7_64x25
// (64 words of 25 bits) for the gate-level simulation of the synthesized
// netlist (dv/gls), written from the macro's port
// list and the behaviour that idscp_ram_macro_1p documents. Function: on a rising clk with ce_in
// high, we_in high writes wd_in at addr_in and also drives rd_out with wd_in; we_in low reads
// addr_in onto rd_out. A cycle without access leaves rd_out unknown (X), and an unknown ce_in,
// we_in or address makes the read data (and, on a write, the whole array) unknown. No write mask.
// Array and read data start unknown: nothing is initialised.
// Latency: one cycle from the access to rd_out.
// The module carries the macro's name and port names (the netlist instantiates it by them).
module fakeram7_64x25 (
    // Clock
    input  logic        clk,
    // Access: enable, write, address, data
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 5:0] addr_in,
    input  logic [24:0] wd_in,
    output logic [24:0] rd_out
);

  localparam int unsigned Depth = 64;

  logic [24:0] mem_q[Depth];

  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b1 && !$isunknown(addr_in)) begin
      mem_q[addr_in] <= wd_in;
      rd_out <= wd_in;
    end else if (ce_in === 1'b1 && we_in === 1'b0 && !$isunknown(addr_in)) begin
      rd_out <= mem_q[addr_in];
    end else if (ce_in === 1'b0) begin
      rd_out <= 'x;
    end else begin
      // Unknown control or address: an unknown write may have hit any word.
      if (we_in !== 1'b0) begin
        for (int i = 0; i < Depth; i++) mem_q[i] <= 'x;
      end
      rd_out <= 'x;
    end
  end

endmodule
