// idscp_fifo: synchronous first-in first-out queue with valid/ready ports.
// Function: Depth entries of Width bits in a circular buffer. One push (in_valid_i && in_ready_o)
// and one pop (out_valid_o && out_ready_i) per cycle; both in the same cycle are allowed unless
// the queue is full (in_ready_o is low when full, independent of out_ready_i). flush_i empties
// the queue at the next edge; a push in the same cycle is dropped.
// Latency: no fall-through; a word pushed into an empty queue is visible on out_* in the next
// cycle. out_valid_o, out_data_o, in_ready_o and count_o come from flops only (no combinational
// path from any input to any output).
`include "idscp_assert.svh"

module idscp_fifo #(
    parameter int unsigned Width = 1,
    parameter int unsigned Depth = 2
) (
    // Clock and reset
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // Synchronous flush: drop every entry
    input  logic                       flush_i,
    // Write port
    input  logic                       in_valid_i,
    output logic                       in_ready_o,
    input  logic [          Width-1:0] in_data_i,
    // Read port
    output logic                       out_valid_o,
    input  logic                       out_ready_i,
    output logic [          Width-1:0] out_data_o,
    // Occupancy
    output logic [$clog2(Depth+1)-1:0] count_o
);

  `IDSCP_STATIC_ASSERT(g_width_check, Width >= 1, "idscp_fifo: Width must be at least 1")
  `IDSCP_STATIC_ASSERT(g_depth_check, Depth >= 1, "idscp_fifo: Depth must be at least 1")

  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CntWidth = $clog2(Depth + 1);
  localparam logic [PtrWidth-1:0] LastPtr = PtrWidth'(Depth - 1);
  localparam logic [CntWidth-1:0] FullCount = CntWidth'(Depth);

  logic [   Width-1:0] mem_q     [Depth];
  logic [PtrWidth-1:0] wr_ptr_q;
  logic [PtrWidth-1:0] wr_ptr_d;
  logic [PtrWidth-1:0] rd_ptr_q;
  logic [PtrWidth-1:0] rd_ptr_d;
  logic [CntWidth-1:0] count_q;
  logic [CntWidth-1:0] count_d;
  logic                push;
  logic                pop;
  logic                out_stall;

  assign in_ready_o  = (count_q != FullCount);
  assign out_valid_o = (count_q != '0);
  assign out_data_o  = mem_q[rd_ptr_q];
  assign count_o     = count_q;

  assign push        = in_valid_i && in_ready_o && !flush_i;
  assign pop         = out_valid_o && out_ready_i && !flush_i;
  // Head entry offered but not taken (used by the output stability check).
  assign out_stall   = out_valid_o && !out_ready_i && !flush_i;

  // Pointers wrap at Depth (Depth need not be a power of two).
  always_comb begin
    wr_ptr_d = wr_ptr_q;
    if (flush_i) begin
      wr_ptr_d = '0;
    end else if (push) begin
      wr_ptr_d = (wr_ptr_q == LastPtr) ? '0 : wr_ptr_q + 1'b1;
    end
  end

  always_comb begin
    rd_ptr_d = rd_ptr_q;
    if (flush_i) begin
      rd_ptr_d = '0;
    end else if (pop) begin
      rd_ptr_d = (rd_ptr_q == LastPtr) ? '0 : rd_ptr_q + 1'b1;
    end
  end

  always_comb begin
    count_d = count_q;
    if (flush_i) begin
      count_d = '0;
    end else if (push && !pop) begin
      count_d = count_q + 1'b1;
    end else if (pop && !push) begin
      count_d = count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_d;
      rd_ptr_q <= rd_ptr_d;
      count_q  <= count_d;
    end
  end

  // Storage is datapath: written on push only, not reset.
  always_ff @(posedge clk_i) begin
    if (push) begin
      mem_q[wr_ptr_q] <= in_data_i;
    end
  end

  `IDSCP_ASSERT(CountBounded, count_q <= FullCount, clk_i, rst_ni)
  `IDSCP_ASSERT(NoOverflow, (count_q == FullCount) |-> !push, clk_i, rst_ni)
  `IDSCP_ASSERT(NoUnderflow, (count_q == '0) |-> !pop, clk_i, rst_ni)
  `IDSCP_ASSERT(OutHeld, out_stall |=> (out_valid_o && $stable(out_data_o)), clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(ControlKnown, {in_ready_o, out_valid_o, count_o}, clk_i, rst_ni)
  // Pointers of a depth that is not a power of two never pass the last entry.
  if ((2 ** PtrWidth) != Depth) begin : g_ptr_check
    `IDSCP_ASSERT(PtrsInRange, (wr_ptr_q <= LastPtr) && (rd_ptr_q <= LastPtr), clk_i, rst_ni)
  end
  `IDSCP_ASSERT_KNOWN(InValidKnown, in_valid_i, clk_i, rst_ni)
  `IDSCP_ASSERT_KNOWN(OutReadyKnown, out_ready_i, clk_i, rst_ni)

endmodule
