// fakeregfile_32x46: bench model of the ASAP7 register-file macro fakeregfile_32x46 (32 words
// of 46 bits, one read and one write port) for the gate-level simulation of the synthesized
// netlist (dv/gls), written from the macro's port list and the behaviour that
// idscp_ram_macro_1r1w and idscp_ram_1r1w document.
// Function: on a rising rclk with ren_in high, rdata_out takes the word at raddr_in; without a
// read it becomes unknown (X). On a rising wclk with wen_in high, the bits of wdata_in selected
// by wmask_in are written at waddr_in. A read of the address written at the same edge returns
// the old word. An unknown enable or address makes the read data (and, on a write, the whole
// array) unknown. Array and read data start unknown: nothing is initialised.
// Latency: one cycle from the read to rdata_out.
// The module carries the macro's name and port names (the netlist instantiates it by them).
module fakeregfile_32x46 (
    // Read port
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 4:0] raddr_in,
    output logic [45:0] rdata_out,
    // Write port
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 4:0] waddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in
);

  localparam int unsigned Depth = 32;

  logic [45:0] mem_q[Depth];

  // Reads sample the array before this edge's write (non-blocking write below).
  always @(posedge rclk) begin
    if (ren_in === 1'b1 && !$isunknown(raddr_in)) begin
      rdata_out <= mem_q[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

  always @(posedge wclk) begin
    if (wen_in === 1'b1 && !$isunknown(waddr_in)) begin
      mem_q[waddr_in] <= (mem_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end else if (wen_in !== 1'b0) begin
      // Unknown write: any word may have been hit.
      for (int i = 0; i < Depth; i++) mem_q[i] <= 'x;
    end
  end

endmodule
