// idscp_cp_regfile: register file of one compute hart, x1..x31 of 32 bits plus even parity.
// Function: flops, two combinational read ports, one write port. x0 reads zero. Each read port
// reports a parity mismatch of the word read (never for x0). Codeword of a register: data bits
// 0..31, even parity bit 32; flip_i is XORed into the codeword written in the same cycle (error
// injection; the caller arms it for one write).
// Latency: read combinational from the flops; a write is visible on the read ports after the edge
// (the caller bypasses the value being written).
`include "idscp_assert.svh"

module idscp_cp_regfile
  import idscp_pkg::*;
  import idscp_cp_pkg::*;
(
    // Clock
    input  logic              clk_i,
    input  logic              rst_ni,
    // Read ports
    input  reg_idx_t          raddr_a_i,
    output word_t             rdata_a_o,
    output logic              perr_a_o,
    input  reg_idx_t          raddr_b_i,
    output word_t             rdata_b_o,
    output logic              perr_b_o,
    // Write port
    input  logic              we_i,
    input  reg_idx_t          waddr_i,
    input  word_t             wdata_i,
    input  logic     [XLen:0] flip_i
);

  localparam int unsigned NumRegs = 32;
  localparam int unsigned WordW = XLen + 1;

  logic [WordW-1:0] mem_q [NumRegs];
  logic [WordW-1:0] wword;

  assign wword = {(^wdata_i), wdata_i} ^ flip_i;

  // Datapath storage without reset: the hart's reset walk writes zero into every register.
  for (genvar r = 1; r < NumRegs; r++) begin : g_reg
    always_ff @(posedge clk_i) begin
      if (we_i && (waddr_i == reg_idx_t'(r))) begin
        mem_q[r] <= wword;
      end
    end
  end
  assign mem_q[0]  = '0;

  assign rdata_a_o = mem_q[raddr_a_i][XLen-1:0];
  assign rdata_b_o = mem_q[raddr_b_i][XLen-1:0];
  assign perr_a_o  = (raddr_a_i != '0) && (^mem_q[raddr_a_i]);
  assign perr_b_o  = (raddr_b_i != '0) && (^mem_q[raddr_b_i]);

  `IDSCP_ASSERT_KNOWN(WriteCtrlKnown, we_i, clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(WriteAddrKnown, we_i ? waddr_i : '0, clk_i, rst_ni)
  `IDSCP_ASSERT(NoWriteX0, we_i |-> (waddr_i != '0), clk_i, rst_ni)

endmodule
